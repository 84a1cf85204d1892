// ============================================================================
// ino_coef_seg.sv : ping-pong W and mu halves of one segment
// ============================================================================

module ino_coef_seg
  import ino_pkg::*;
#(
    parameter  int DET_BANDS    = 64,
    parameter  int SEG          = 0,
    parameter  int TARGETS      = 0,
    localparam int W_WORDS      = w_words(DET_BANDS),
    localparam int W_AW         = $clog2(W_WORDS),
    localparam int MU_AW        = $clog2(DET_BANDS),
    localparam int MU_WORDS     = mu_words(DET_BANDS, TARGETS),
    localparam int MU_RAM_AW    = addr_bits(MU_WORDS),
    localparam int MU_DATA_W    = mu_data_w(TARGETS),
    localparam int TARGET_SLOTS = max2(TARGETS, 1),
    localparam int WINDOW_W     = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Line start events
    input logic i_line_start,
    input logic i_block_first,
    input logic i_restart,
    input logic i_mode_change,
    input logic i_new_mode,
    input logic i_seg_restart,
    input logic i_in_use,

    // Owner reads steered to this segment
    input  logic                i_w_rd,
    input  logic [    W_AW-1:0] i_w_addr,
    output logic                o_w_ok,
    output logic [W_WORD_W-1:0] o_w_rdata,
    input  logic                i_mu_rd,
    input  logic [   MU_AW-1:0] i_mu_addr,
    output logic                o_mu_ok,
    output logic [    MU_W-1:0] o_mu_rdata,

    // Filter coefficients of a mu read, and constant reads on the mu port
    output logic [TARGET_SLOTS*VM_W-1:0] o_vm_rdata,
    input  logic                         i_const_rd,
    input  logic [         TARGET_W-1:0] i_const_target,
    output logic                         o_const_ok,
    output logic [       MF_CONST_W-1:0] o_const_rdata,

    // Writes to the inactive half, applied in the next cycle
    input logic                 i_w_wr,
    input logic                 i_mu_wr,
    input logic [     W_AW-1:0] i_w_wr_addr,
    input logic [ W_WORD_W-1:0] i_w_wr_data,
    input logic [MU_RAM_AW-1:0] i_mu_wr_addr,
    input logic [MU_DATA_W-1:0] i_mu_wr_data,

    // Inactive half updates
    input logic                i_open,
    input logic                i_upload_done,
    input logic [    WE_W-1:0] i_upload_exp,
    input logic                i_upload_mode,
    input logic                i_fact_done,
    input logic [    WE_W-1:0] i_fact_exp,
    input logic [WINDOW_W-1:0] i_fact_window,
    input logic                i_fact_fail,

    // Filter fields of the inactive half
    input logic                              i_host_mask_wr,
    input logic [TARGET_SLOTS-1:0]           i_host_mask,
    input logic                              i_host_ev_wr,
    input logic [    TARGET_W-1:0]           i_host_target,
    input logic [        EV_W-1:0]           i_host_ev,
    input logic [TARGET_SLOTS-1:0]           i_fact_mask,
    input logic [TARGET_SLOTS-1:0][EV_W-1:0] i_fact_ev,
    input logic [    MF_GEN_W-1:0]           i_fact_gen,

    // Active half
    output logic                o_active,
    output logic                o_valid,
    output logic                o_host,
    output logic                o_stale,
    output logic [WINDOW_W-1:0] o_window,
    output logic [    WE_W-1:0] o_exp,
    output logic                o_pending,

    // Filter fields of the active half
    output logic [TARGET_SLOTS-1:0]           o_target_mask,
    output logic [TARGET_SLOTS-1:0][EV_W-1:0] o_ev,
    output logic [    MF_GEN_W-1:0]           o_gen,

    // Memory events: W bank 0, W bank 1, mu bank 0, mu bank 1
    output edac_evt_t [3:0] o_evt
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int BANKS = 2;
  localparam int PORTS = 2 * BANKS;
  localparam int RETURN_W = EDAC_RD_LAT * PORTS;

  localparam logic [W_AW-1:0] W_LAST = W_AW'(W_WORDS - 1);
  localparam logic [MU_RAM_AW-1:0] MU_LAST = MU_RAM_AW'(MU_WORDS - 1);

  // ==========================================================================
  // Half state (TMR)
  // ==========================================================================
  logic                           active_r;
  logic                           active_nxt;

  logic [BANKS-1:0]               valid_r;
  logic [BANKS-1:0]               valid_nxt;
  logic [BANKS-1:0]               host_r;
  logic [BANKS-1:0]               host_nxt;
  logic [BANKS-1:0]               pending_r;
  logic [BANKS-1:0]               pending_nxt;
  logic [BANKS-1:0]               stale_r;
  logic [BANKS-1:0]               stale_nxt;
  logic [BANKS-1:0]               mode_r;
  logic [BANKS-1:0]               mode_nxt;
  logic [BANKS-1:0][    WE_W-1:0] exp_r;
  logic [BANKS-1:0][    WE_W-1:0] exp_nxt;
  logic [BANKS-1:0][WINDOW_W-1:0] window_r;
  logic [BANKS-1:0][WINDOW_W-1:0] window_nxt;

  ino_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_active (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (active_nxt),
      .o_q    (active_r)
  );

  // ==========================================================================
  // Restart drops and swap
  // ==========================================================================
  logic             restart_now;
  logic             mode_now;
  logic             onboard_drop;
  logic [BANKS-1:0] drop;
  logic [BANKS-1:0] pending_kept;
  logic             swap;
  logic             act_now;
  logic             idle_now;

  // Dropped halves lose their pending flag before the swap looks at them. A
  // mode change also drops host halves uploaded under the other mode.
  always_comb begin
    restart_now  = i_line_start & i_restart;
    mode_now     = restart_now & i_mode_change;
    onboard_drop = restart_now | (i_line_start & i_seg_restart);
    for (int b = 0; b < BANKS; b++) begin
      drop[b] = (onboard_drop & ~host_r[b]) | (mode_now & host_r[b] & (mode_r[b] != i_new_mode));
      pending_kept[b] = pending_r[b] & ~drop[b];
    end
    swap     = i_line_start & i_block_first & i_in_use & pending_kept[~active_r];
    act_now  = active_r ^ swap;
    idle_now = ~act_now;
  end

  // ==========================================================================
  // Half next state
  // ==========================================================================
  logic [BANKS-1:0] dbl;

  always_comb begin
    valid_nxt   = valid_r;
    host_nxt    = host_r;
    pending_nxt = pending_kept;
    stale_nxt   = stale_r;
    mode_nxt    = mode_r;
    exp_nxt     = exp_r;
    window_nxt  = window_r;
    active_nxt  = act_now;

    // Restart
    for (int b = 0; b < BANKS; b++) begin
      if (drop[b]) begin
        valid_nxt[b] = 1'b0;
      end
    end

    // Swap
    if (swap) begin
      pending_nxt[act_now] = 1'b0;
    end

    // Upload opens or on-board run writes
    if (i_open) begin
      valid_nxt[idle_now]   = 1'b0;
      pending_nxt[idle_now] = 1'b0;
    end

    // Upload or run complete
    if (i_upload_done) begin
      valid_nxt[idle_now]   = 1'b1;
      pending_nxt[idle_now] = 1'b1;
      host_nxt[idle_now]    = 1'b1;
      stale_nxt[idle_now]   = 1'b0;
      mode_nxt[idle_now]    = i_upload_mode;
      exp_nxt[idle_now]     = i_upload_exp;
      window_nxt[idle_now]  = '0;
    end else if (i_fact_done) begin
      valid_nxt[idle_now]   = 1'b1;
      pending_nxt[idle_now] = 1'b1;
      host_nxt[idle_now]    = 1'b0;
      stale_nxt[idle_now]   = 1'b0;
      exp_nxt[idle_now]     = i_fact_exp;
      window_nxt[idle_now]  = i_fact_window;
    end

    // Failed run: the active coefficients are now stale. A half that waits
    // for its swap (a host upload that ended during the run) is kept.
    if (i_fact_fail) begin
      if (!pending_nxt[idle_now]) begin
        valid_nxt[idle_now] = 1'b0;
      end
      stale_nxt[act_now] = 1'b1;
    end

    // Uncorrectable word
    for (int b = 0; b < BANKS; b++) begin
      if (dbl[b]) begin
        valid_nxt[b]   = 1'b0;
        pending_nxt[b] = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Registered bank requests
  // ==========================================================================
  // Writes land one cycle after the idle half is chosen, and the read selects
  // come from the next state, so every RAM request leaves flops. Only a mu
  // read in a swap cycle needs the swap. Its select is registered one cycle
  // ahead for each way the line can drop a pending half, so the line start
  // flags only pick one of them.
  typedef struct packed {
    logic [BANKS-1:0]      w_wr;
    logic [BANKS-1:0]      mu_wr;
    logic [BANKS-1:0]      read_sel;
    logic [BANKS-1:0]      sel_plain;
    logic [BANKS-1:0]      sel_host;
    logic [1:0][BANKS-1:0] sel_mode;
  } request_t;

  request_t             request_nxt;
  request_t             request_r;
  logic                 keep_plain;
  logic                 keep_host;
  logic     [BANKS-1:0] read_sel;
  logic     [BANKS-1:0] swap_sel;
  logic     [BANKS-1:0] early_sel;
  logic     [BANKS-1:0] mu_sel;

  always_comb begin
    keep_plain = pending_nxt[~active_nxt];
    keep_host  = keep_plain & host_nxt[~active_nxt];
    for (int b = 0; b < BANKS; b++) begin
      read_sel[b] = (1'(b) == active_nxt) & valid_nxt[b];
      swap_sel[b] = (1'(b) != active_nxt) & valid_nxt[b];
      request_nxt.w_wr[b] = (1'(b) == idle_now) & i_w_wr;
      request_nxt.mu_wr[b] = (1'(b) == idle_now) & i_mu_wr;
    end
    request_nxt.read_sel  = read_sel;
    request_nxt.sel_plain = keep_plain ? swap_sel : read_sel;
    request_nxt.sel_host  = keep_host ? swap_sel : read_sel;
    for (int m = 0; m < 2; m++) begin
      if (keep_host && (mode_nxt[~active_nxt] == 1'(m))) begin
        request_nxt.sel_mode[m] = swap_sel;
      end else begin
        request_nxt.sel_mode[m] = read_sel;
      end
    end
  end

  ino_tmr_reg #(
      .WIDTH      ($bits(request_t)),
      .RESET_VALUE('0)
  ) u_request (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (request_nxt),
      .o_q    (request_r)
  );

  // Select of a block's first line start
  always_comb begin
    if (i_restart) begin
      early_sel = i_mode_change ? request_r.sel_mode[i_new_mode] : request_r.sel_host;
    end else begin
      early_sel = i_seg_restart ? request_r.sel_host : request_r.sel_plain;
    end
  end

  // Slot 0 always belongs to segment 0, so only segment 0 can see a mu read
  // in its swap cycle
  if (SEG == 0) begin : g_swap_read
    assign mu_sel = (i_line_start & i_block_first) ? early_sel : request_r.read_sel;
  end else begin : g_plain_read
    assign mu_sel = request_r.read_sel;
  end

  // ==========================================================================
  // Banks
  // ==========================================================================
  logic [    BANKS-1:0]                w_read;
  logic [    BANKS-1:0]                w_req;
  logic [    BANKS-1:0][     W_AW-1:0] w_addr;
  logic [    BANKS-1:0][ W_WORD_W-1:0] w_rdata;
  logic [    BANKS-1:0]                w_rerr;
  logic [    BANKS-1:0]                w_sweep_dbl;
  logic [    BANKS-1:0]                mu_read;
  logic [    BANKS-1:0]                mu_req;
  logic [    BANKS-1:0][MU_RAM_AW-1:0] mu_addr;
  logic [    BANKS-1:0][MU_DATA_W-1:0] mu_rdata;
  logic [    BANKS-1:0]                mu_rerr;
  logic [    BANKS-1:0]                mu_sweep_dbl;
  logic [    BANKS-1:0]                w_return;
  logic [    BANKS-1:0]                mu_return;

  // Constant words follow the bands in the mu RAM and share its read port
  logic                                mu_port_rd;
  logic [MU_RAM_AW-1:0]                mu_rd_addr;

  if (TARGETS > 0) begin : g_const_read
    assign mu_port_rd = i_mu_rd | i_const_rd;
    assign mu_rd_addr = i_const_rd ? MU_RAM_AW'(DET_BANDS) + MU_RAM_AW'(i_const_target)
                                   : MU_RAM_AW'(i_mu_addr);
  end else begin : g_band_read
    assign mu_port_rd = i_mu_rd;
    assign mu_rd_addr = i_mu_addr;
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank

    // Owner access
    always_comb begin
      w_read[b]  = i_w_rd & request_r.read_sel[b];
      mu_read[b] = mu_port_rd & mu_sel[b];
      w_req[b]   = request_r.w_wr[b] | w_read[b];
      mu_req[b]  = request_r.mu_wr[b] | mu_read[b];
      w_addr[b]  = request_r.w_wr[b] ? i_w_wr_addr : i_w_addr;
      mu_addr[b] = request_r.mu_wr[b] ? i_mu_wr_addr : mu_rd_addr;
    end

    // Control registers
    ino_tmr_reg #(
        .WIDTH      (1),
        .RESET_VALUE(1'b0)
    ) u_valid (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (1'b1),
        .i_d    (valid_nxt[b]),
        .o_q    (valid_r[b])
    );

    ino_tmr_reg #(
        .WIDTH      (1),
        .RESET_VALUE(1'b0)
    ) u_host (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (1'b1),
        .i_d    (host_nxt[b]),
        .o_q    (host_r[b])
    );

    ino_tmr_reg #(
        .WIDTH      (1),
        .RESET_VALUE(1'b0)
    ) u_pending (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (1'b1),
        .i_d    (pending_nxt[b]),
        .o_q    (pending_r[b])
    );

    ino_tmr_reg #(
        .WIDTH      (1),
        .RESET_VALUE(1'b0)
    ) u_stale (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (1'b1),
        .i_d    (stale_nxt[b]),
        .o_q    (stale_r[b])
    );

    ino_tmr_reg #(
        .WIDTH      (1),
        .RESET_VALUE(1'b0)
    ) u_mode (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (1'b1),
        .i_d    (mode_nxt[b]),
        .o_q    (mode_r[b])
    );

    ino_tmr_reg #(
        .WIDTH      (WE_W),
        .RESET_VALUE('0)
    ) u_exp (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (1'b1),
        .i_d    (exp_nxt[b]),
        .o_q    (exp_r[b])
    );

    ino_tmr_reg #(
        .WIDTH      (WINDOW_W),
        .RESET_VALUE('0)
    ) u_window (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (1'b1),
        .i_d    (window_nxt[b]),
        .o_q    (window_r[b])
    );

    // Memories, swept while the half is valid
    ino_edac_ram #(
        .WORDS     (W_WORDS),
        .DATA_W    (W_WORD_W),
        .MEM       (MEM_WBANK),
        .INST      (2 * SEG + b),
        .WRITE_BACK(1),
        .SWEEP     (1)
    ) u_w_ram (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_req       (w_req[b]),
        .i_we        (request_r.w_wr[b]),
        .i_addr      (w_addr[b]),
        .i_wdata     (i_w_wr_data),
        .i_free      (~w_req[b]),
        .i_sweep_en  (valid_r[b]),
        .i_sweep_last(W_LAST),
        .o_rvalid    (),
        .o_rdata     (w_rdata[b]),
        .o_rerr      (w_rerr[b]),
        .o_evt       (o_evt[b]),
        .o_sweep_dbl (w_sweep_dbl[b])
    );

    ino_edac_ram #(
        .WORDS     (MU_WORDS),
        .DATA_W    (MU_DATA_W),
        .MEM       (MEM_MUBANK),
        .INST      (2 * SEG + b),
        .WRITE_BACK(1),
        .SWEEP     (1)
    ) u_mu_ram (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_req       (mu_req[b]),
        .i_we        (request_r.mu_wr[b]),
        .i_addr      (mu_addr[b]),
        .i_wdata     (i_mu_wr_data),
        .i_free      (~mu_req[b]),
        .i_sweep_en  (valid_r[b]),
        .i_sweep_last(MU_LAST),
        .o_rvalid    (),
        .o_rdata     (mu_rdata[b]),
        .o_rerr      (mu_rerr[b]),
        .o_evt       (o_evt[BANKS+b]),
        .o_sweep_dbl (mu_sweep_dbl[b])
    );

    // Owner reads carry their bank, so a late error lands on the right one
    assign dbl[b] = (w_return[b] & w_rerr[b]) | (mu_return[b] & mu_rerr[b])
                    | (valid_r[b] & (w_sweep_dbl[b] | mu_sweep_dbl[b]));
  end

  // ==========================================================================
  // Read return
  // ==========================================================================
  // The bank of every owner read travels with it as the select of the
  // returning data, triplicated like the request
  logic [EDAC_RD_LAT-1:0][PORTS-1:0] return_nxt;
  logic [EDAC_RD_LAT-1:0][PORTS-1:0] return_r;

  always_comb begin
    return_nxt[0] = {w_read, mu_read};
    for (int s = 1; s < EDAC_RD_LAT; s++) begin
      return_nxt[s] = return_r[s-1];
    end
  end

  ino_tmr_reg #(
      .WIDTH      (RETURN_W),
      .RESET_VALUE('0)
  ) u_return (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (return_nxt),
      .o_q    (return_r)
  );

  assign {w_return, mu_return} = return_r[EDAC_RD_LAT-1];

  // A word is good only if its half is still valid when the data returns.
  // A bad word found by a read of the same cycle, in either RAM of the
  // half, counts too, because the half is invalid from that read on.
  logic [    BANKS-1:0] w_good;
  logic [    BANKS-1:0] mu_good;
  logic [MU_DATA_W-1:0] mu_word;

  always_comb begin
    o_w_rdata = '0;
    mu_word   = '0;
    for (int b = 0; b < BANKS; b++) begin
      w_good[b]  = w_return[b] & valid_r[b] & ~dbl[b];
      mu_good[b] = mu_return[b] & valid_r[b] & ~dbl[b];
      o_w_rdata  = o_w_rdata | (w_good[b] ? w_rdata[b] : '0);
      mu_word    = mu_word | (mu_good[b] ? mu_rdata[b] : '0);
    end
  end

  assign o_w_ok = |w_good;

  // A constant read is marked through the read latency, triplicated like the
  // bank select, so that its word never reaches the band outputs
  if (TARGETS > 0) begin : g_word_return
    logic [EDAC_RD_LAT-1:0] const_nxt;
    logic [EDAC_RD_LAT-1:0] const_r;
    logic                   const_word;

    always_comb begin
      const_nxt[0] = i_const_rd;
      for (int s = 1; s < EDAC_RD_LAT; s++) begin
        const_nxt[s] = const_r[s-1];
      end
    end

    ino_tmr_reg #(
        .WIDTH      (EDAC_RD_LAT),
        .RESET_VALUE('0)
    ) u_const_return (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (1'b1),
        .i_d    (const_nxt),
        .o_q    (const_r)
    );

    assign const_word    = const_r[EDAC_RD_LAT-1];
    assign o_mu_ok       = |mu_good & ~const_word;
    assign o_const_ok    = |mu_good & const_word;
    assign o_mu_rdata    = const_word ? '0 : mu_word[MU_W-1:0];
    assign o_vm_rdata    = const_word ? '0 : mu_word[MU_W+:TARGETS*VM_W];
    assign o_const_rdata = const_word ? mu_word[MF_CONST_W-1:0] : '0;
  end else begin : g_band_return
    logic [TARGET_W:0] unused_const;

    assign unused_const  = {i_const_rd, i_const_target};
    assign o_mu_ok       = |mu_good;
    assign o_mu_rdata    = mu_word;
    assign o_vm_rdata    = '0;
    assign o_const_ok    = 1'b0;
    assign o_const_rdata = '0;
  end

  // ==========================================================================
  // Status
  // ==========================================================================
  assign o_active  = active_r;
  assign o_valid   = valid_r[active_r];
  assign o_host    = host_r[active_r];
  assign o_stale   = stale_r[active_r];
  assign o_window  = valid_r[active_r] ? window_r[active_r] : '0;
  assign o_exp     = exp_r[active_r];
  assign o_pending = pending_r[~active_r];

  // ==========================================================================
  // Filter fields of the halves (TMR)
  // ==========================================================================
  // The target mask of an idle half is cleared when an upload opens or a run
  // starts writing it, so a host that writes no mask leaves no target valid.
  // A host half carries generation 0.
  if (TARGETS > 0) begin : g_filter
    logic [BANKS-1:0][ TARGETS-1:0]           mask_r;
    logic [BANKS-1:0][ TARGETS-1:0]           mask_nxt;
    logic [BANKS-1:0][ TARGETS-1:0][EV_W-1:0] ev_r;
    logic [BANKS-1:0][ TARGETS-1:0][EV_W-1:0] ev_nxt;
    logic [BANKS-1:0][MF_GEN_W-1:0]           gen_r;
    logic [BANKS-1:0][MF_GEN_W-1:0]           gen_nxt;

    always_comb begin
      mask_nxt = mask_r;
      ev_nxt   = ev_r;
      gen_nxt  = gen_r;

      // Upload opens or on-board run writes
      if (i_open) begin
        mask_nxt[idle_now] = '0;
      end

      // Host writes
      if (i_host_mask_wr) begin
        mask_nxt[idle_now] = i_host_mask;
      end
      for (int k = 0; k < TARGETS; k++) begin
        if (i_host_ev_wr && (i_host_target == TARGET_W'(k))) begin
          ev_nxt[idle_now][k] = i_host_ev;
        end
      end

      // Upload or run complete
      if (i_upload_done) begin
        gen_nxt[idle_now] = '0;
      end else if (i_fact_done) begin
        mask_nxt[idle_now] = i_fact_mask;
        ev_nxt[idle_now]   = i_fact_ev;
        gen_nxt[idle_now]  = i_fact_gen;
      end
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_half
      ino_tmr_reg #(
          .WIDTH      (TARGETS),
          .RESET_VALUE('0)
      ) u_mask (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_en   (1'b1),
          .i_d    (mask_nxt[b]),
          .o_q    (mask_r[b])
      );

      ino_tmr_reg #(
          .WIDTH      (TARGETS * EV_W),
          .RESET_VALUE('0)
      ) u_ev (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_en   (1'b1),
          .i_d    (ev_nxt[b]),
          .o_q    (ev_r[b])
      );

      ino_tmr_reg #(
          .WIDTH      (MF_GEN_W),
          .RESET_VALUE('0)
      ) u_gen (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_en   (1'b1),
          .i_d    (gen_nxt[b]),
          .o_q    (gen_r[b])
      );
    end

    // No target is valid in an invalid half
    assign o_target_mask = valid_r[active_r] ? mask_r[active_r] : '0;
    assign o_ev          = ev_r[active_r];
    assign o_gen         = gen_r[active_r];
  end else begin : g_no_filter
    logic unused_filter;

    assign unused_filter = ^{i_host_mask_wr, i_host_mask, i_host_ev_wr, i_host_target, i_host_ev,
                             i_fact_mask, i_fact_ev, i_fact_gen};
    assign o_target_mask = '0;
    assign o_ev = '0;
    assign o_gen = '0;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_swap_at_block_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n ##1 (active_r != $past(
      active_r
  )) |-> $past(
      i_line_start & i_block_first & i_in_use
  ))
  else $error("segment %0d: swap outside the first line start of a block", SEG);

  a_swap_needs_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap |-> pending_r[~active_r])
  else $error("segment %0d: swap without a pending half", SEG);

  a_active_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !request_r.w_wr[act_now] && !request_r.mu_wr[act_now])
  else $error("segment %0d: write to the active half", SEG);

  a_swap_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_line_start && i_block_first && i_in_use
    |-> (early_sel == (valid_r[act_now] ? BANKS'(1) << act_now : '0)))
  else $error("segment %0d: registered swap selects disagree with the swap", SEG);

  if (SEG != 0) begin : g_assert_plain_read
    a_no_swap_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(mu_port_rd && i_line_start))
    else $error("segment %0d: mu read in a line start cycle", SEG);
  end

  a_w_read_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_w_rd |-> !swap && (request_r.read_sel == (valid_r[act_now] ? BANKS'(1) << act_now : '0)))
  else $error("segment %0d: W read select disagrees with the active half", SEG);

  a_mu_read_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mu_port_rd |-> (mu_sel == (valid_r[act_now] ? BANKS'(1) << act_now : '0)))
  else $error("segment %0d: mu read select disagrees with the active half", SEG);

  if (TARGETS > 0) begin : g_assert_const
    a_const_not_with_band :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_const_rd && i_mu_rd))
    else $error("segment %0d: constant and band read in one cycle", SEG);

    a_const_target_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_const_rd |-> (int'(i_const_target) < TARGETS))
    else $error("segment %0d: constant read of a target outside the build", SEG);

    a_host_filter_write_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_host_mask_wr || i_host_ev_wr) |-> !i_fact_done && !i_upload_done)
    else $error("segment %0d: host filter write beside the end of an upload or run", SEG);
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_assert
    a_w_one_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(request_r.w_wr[b] && w_read[b]))
    else $error("segment %0d: W RAM %0d read and written in one cycle", SEG, b);

    a_mu_one_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(request_r.mu_wr[b] && mu_read[b]))
    else $error("segment %0d: mu RAM %0d read and written in one cycle", SEG, b);
  end

  // The request of a registered write cleared its half's pending flag, so the
  // write never lands in a half that swaps in under it.
  a_written_half_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (request_r.w_wr != '0) || (request_r.mu_wr != '0) |-> !pending_r[~active_r])
  else $error("segment %0d: write to a pending half", SEG);

  a_write_one_ram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      request_r.w_wr
  ) && $onehot0(
      request_r.mu_wr
  ))
  else $error("segment %0d: write to both halves", SEG);

  a_mode_change_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && mode_now && !i_upload_done && !i_fact_done
    |=> (valid_r & ~(host_r & ~(mode_r ^ {BANKS{$past(
      i_new_mode
  )}}))) == '0)
  else $error("segment %0d: a half survives a mode change it does not match", SEG);

  a_segment_restart_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_line_start && i_seg_restart && !i_fact_done
    |=> ((valid_r | pending_r) & ~host_r) == '0)
  else $error("segment %0d: on-board half survives a segment restart", SEG);

  a_done_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_upload_done && i_fact_done))
  else $error("segment %0d: upload and run end in one cycle", SEG);
`endif

endmodule
