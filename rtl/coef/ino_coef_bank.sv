// ============================================================================
// ino_coef_bank.sv : per-segment ping-pong W and mu banks, host upload
// ============================================================================

module ino_coef_bank
  import ino_pkg::*;
#(
    parameter  int DET_BANDS    = 64,
    parameter  int SEGMENTS     = 4,
    parameter  int TARGETS      = 0,
    localparam int W_WORDS      = w_words(DET_BANDS),
    localparam int W_AW         = $clog2(W_WORDS),
    localparam int TARGET_SLOTS = max2(TARGETS, 1)
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input sched_t     i_sched,
    input seq_ctx_t   i_ctx,
    input seg_sched_t i_seg,

    // Score engine
    input  logic                i_w_rd,
    input  logic [    W_AW-1:0] i_w_addr,
    output logic [W_WORD_W-1:0] o_w_rdata,
    output logic                o_w_ok,
    output logic [    WE_W-1:0] o_w_exp,

    // Filter fields of the active half, with the exponent
    output logic [TARGET_SLOTS-1:0]           o_target_mask,
    output logic [TARGET_SLOTS-1:0][EV_W-1:0] o_ev,
    output logic [    MF_GEN_W-1:0]           o_gen,

    // Feed
    input  logic            i_mu_rd,
    input  logic [     5:0] i_mu_addr,
    output logic [MU_W-1:0] o_mu_rdata,
    output logic            o_mu_ok,

    // Coefficients of a band read, constant reads on the mu port
    output logic [TARGET_SLOTS*VM_W-1:0] o_vm_rdata,
    input  logic                         i_const_rd,
    input  logic [         TARGET_W-1:0] i_const_target,
    output logic                         o_const_ok,
    output logic [       MF_CONST_W-1:0] o_const_rdata,

    // Host upload
    input  logic                      i_host_mode,
    input  logic                      i_upload_done,
    input  logic      [SEGMENT_W-1:0] i_upload_seg,
    input  logic                      i_segmented_cfg,
    input  host_req_t                 i_host,
    output host_rsp_t                 o_host,

    // Factorization engine
    input logic                 i_fact_wr,
    input logic [     W_AW-1:0] i_fact_w_addr,
    input logic [ W_WORD_W-1:0] i_fact_w_data,
    input logic                 i_fact_mu_wr,
    input logic [          5:0] i_fact_mu_addr,
    input logic [     MU_W-1:0] i_fact_mu_data,
    input logic                 i_fact_done,
    input logic [     WE_W-1:0] i_fact_exp,
    input logic [          7:0] i_fact_window,
    input logic                 i_fact_fail,
    input logic [SEGMENT_W-1:0] i_fact_seg,

    // Factorization engine, filter words and fields
    input logic [TARGET_SLOTS*VM_W-1:0]           i_fact_vm_data,
    input logic                                   i_fact_const_wr,
    input logic [         TARGET_W-1:0]           i_fact_const_target,
    input logic [       MF_CONST_W-1:0]           i_fact_const_data,
    input logic [     TARGET_SLOTS-1:0]           i_fact_mask,
    input logic [     TARGET_SLOTS-1:0][EV_W-1:0] i_fact_ev,
    input logic [         MF_GEN_W-1:0]           i_fact_gen,

    // Status of segment 0
    output logic       o_active_valid,
    output logic       o_active_host,
    output logic       o_active_stale,
    output logic [7:0] o_active_window,
    output logic       o_active_bank,
    output logic       o_pending,
    output logic       o_upload_open,

    // Status by segment
    output logic [MAX_SEGMENTS-1:0]      o_seg_valid,
    output logic [MAX_SEGMENTS-1:0]      o_seg_host,
    output logic [MAX_SEGMENTS-1:0]      o_seg_stale,
    output logic [MAX_SEGMENTS-1:0]      o_seg_pending,
    output logic [MAX_SEGMENTS-1:0]      o_seg_bank,
    output logic [MAX_SEGMENTS-1:0][7:0] o_seg_window,

    // Memory events by segment: W bank 0, W bank 1, mu bank 0, mu bank 1
    output edac_evt_t [4*SEGMENTS-1:0] o_evt
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int T = tri_entries(DET_BANDS);
  localparam int MU_AW = $clog2(DET_BANDS);
  localparam int MU_WORDS = mu_words(DET_BANDS, TARGETS);
  localparam int MU_RAM_AW = addr_bits(MU_WORDS);
  localparam int MU_DATA_W = mu_data_w(TARGETS);
  localparam int ENTRY_W = 12;
  localparam int WINDOW_W = 8;

  localparam logic [1:0] WIN_MU = 2'b01;
  localparam logic [1:0] WIN_W = 2'b10;

  // Filter windows inside the mu window, offsets of bits 13:0
  localparam logic [13:0] FILTER_CONST = 14'h0400;
  localparam logic [13:0] FILTER_EV = 14'h0500;
  localparam logic [13:0] FILTER_MASK = 14'h0580;
  localparam logic [13:0] FILTER_VM = 14'h0800;

  // ==========================================================================
  // Upload state (TMR)
  // ==========================================================================
  logic                 upload_open_r;
  logic                 upload_open_nxt;
  logic [     WE_W-1:0] host_exp_r;
  logic [     WE_W-1:0] host_exp_nxt;
  logic [SEGMENT_W-1:0] upload_seg_r;
  logic [SEGMENT_W-1:0] upload_seg_nxt;

  ino_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_upload_open (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (upload_open_nxt),
      .o_q    (upload_open_r)
  );

  ino_tmr_reg #(
      .WIDTH      (WE_W),
      .RESET_VALUE('0)
  ) u_host_exp (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (host_exp_nxt),
      .o_q    (host_exp_r)
  );

  ino_tmr_reg #(
      .WIDTH      (SEGMENT_W),
      .RESET_VALUE('0)
  ) u_upload_seg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (upload_seg_nxt),
      .o_q    (upload_seg_r)
  );

  // ==========================================================================
  // Host request decode
  // ==========================================================================
  logic               req_is_exp;
  logic               req_is_mu;
  logic               req_is_w;
  logic [ENTRY_W-1:0] req_index;
  logic               req_is_filter;
  logic               req_ok;

  always_comb begin
    req_index = i_host.addr[ENTRY_W+1:2];
    req_is_exp = i_host.addr == '0;
    req_is_mu  = (i_host.addr[15:14] == WIN_MU) && (i_host.addr[1:0] == 2'b00)
                 && (req_index < ENTRY_W'(DET_BANDS));
    req_is_w   = (i_host.addr[15:14] == WIN_W) && (i_host.addr[1:0] == 2'b00)
                 && (req_index < ENTRY_W'(T));
    if (i_host.we) begin
      req_ok = i_host_mode & (req_is_exp | req_is_mu | req_is_w | req_is_filter);
    end else begin
      req_ok = req_is_exp;
    end
  end

  // Accepted write, applied in the cycle after the request. The kind, index
  // and segment decide whether and where a host word is written, so they are
  // triplicated.
  typedef struct packed {
    logic                 exp;
    logic                 mu;
    logic                 w;
    logic [ENTRY_W-1:0]   index;
    logic [SEGMENT_W-1:0] seg;
  } host_write_t;

  host_write_t                   hw_nxt;
  host_write_t                   hw_r;
  logic                          hw_exp_r;
  logic                          hw_mu_r;
  logic                          hw_w_r;
  logic        [    ENTRY_W-1:0] hw_index_r;
  logic        [AXIL_DATA_W-1:0] hw_data_r;
  host_rsp_t                     rsp_r;

  // The index and segment are cleared without a host write, so the copies
  // never take an idle request's unknown address, which would break their
  // agreement check in simulation
  always_comb begin
    hw_nxt.exp   = i_host.req & i_host.we & req_ok & req_is_exp;
    hw_nxt.mu    = i_host.req & i_host.we & req_ok & req_is_mu;
    hw_nxt.w     = i_host.req & i_host.we & req_ok & req_is_w;
    hw_nxt.index = (i_host.req & i_host.we) ? req_index : '0;
    hw_nxt.seg   = (i_host.req & i_host.we) ? i_upload_seg : '0;
  end

  ino_tmr_reg #(
      .WIDTH      ($bits(host_write_t)),
      .RESET_VALUE('0)
  ) u_host_write (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (hw_nxt),
      .o_q    (hw_r)
  );

  assign hw_exp_r   = hw_r.exp;
  assign hw_mu_r    = hw_r.mu;
  assign hw_w_r     = hw_r.w;
  assign hw_index_r = hw_r.index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hw_data_r <= '0;
      rsp_r     <= '0;
    end else begin
      hw_data_r   <= i_host.wdata;
      rsp_r.ack   <= i_host.req;
      rsp_r.err   <= i_host.req & ~req_ok;
      rsp_r.rdata <= (i_host.req & ~i_host.we & req_ok) ? AXIL_DATA_W'(host_exp_r) : '0;
    end
  end

  assign o_host = rsp_r;

  // ==========================================================================
  // Filter windows
  // ==========================================================================
  // Coefficients of a band are staged and stored with its mu, since both
  // share one codeword. The band of a coefficient write is only range
  // checked, and the staging goes with the next MU_b write, whatever its band.
  // The low half of a constant is staged likewise and stored by the write of
  // its high half.
  logic                         hw_filter_any;
  logic                         host_const_wr;
  logic                         host_mask_wr;
  logic                         host_ev_wr;
  logic                         fact_const_wr;
  logic                         const_clear;
  logic [         TARGET_W-1:0] clear_target;
  logic [         TARGET_W-1:0] hw_target;
  logic [TARGET_SLOTS*VM_W-1:0] vm_stage;
  logic [      AXIL_DATA_W-1:0] const_stage;

  if (TARGETS > 0) begin : g_filter_host
    localparam logic [3:0] TARGET_END = 4'(TARGETS);
    localparam logic [6:0] BAND_END = 7'(DET_BANDS);

    typedef struct packed {
      logic                vm;
      logic                const_low;
      logic                const_high;
      logic                ev;
      logic                mask;
      logic [TARGET_W-1:0] target;
    } filter_write_t;

    logic          [           13:0]           offset;
    logic                                      in_window;
    logic                                      const_known;
    logic                                      ev_known;
    logic                                      vm_known;
    logic                                      is_const;
    logic                                      is_ev;
    logic                                      is_mask;
    logic                                      is_vm;
    logic                                      write_go;
    filter_write_t                             fw_nxt;
    filter_write_t                             fw_r;
    logic          [    TARGETS-1:0][VM_W-1:0] vm_stage_r;
    logic          [AXIL_DATA_W-1:0]           const_stage_r;

    // Decode
    always_comb begin
      offset        = i_host.addr[13:0];
      in_window     = (i_host.addr[15:14] == WIN_MU) && (i_host.addr[1:0] == 2'b00);
      const_known   = {1'b0, offset[5:3]} < TARGET_END;
      ev_known      = {1'b0, offset[4:2]} < TARGET_END;
      vm_known      = ({1'b0, offset[10:8]} < TARGET_END) && ({1'b0, offset[7:2]} < BAND_END);
      is_const      = in_window && (offset[13:6] == FILTER_CONST[13:6]) && const_known;
      is_ev         = in_window && (offset[13:5] == FILTER_EV[13:5]) && ev_known;
      is_mask       = in_window && (offset == FILTER_MASK);
      is_vm         = in_window && (offset[13:11] == FILTER_VM[13:11]) && vm_known;
      req_is_filter = is_const | is_ev | is_mask | is_vm;
    end

    // Accepted write, triplicated like the host write
    always_comb begin
      write_go          = i_host.req & i_host.we & req_ok;
      fw_nxt.vm         = write_go & is_vm;
      fw_nxt.const_low  = write_go & is_const & ~offset[2];
      fw_nxt.const_high = write_go & is_const & offset[2];
      fw_nxt.ev         = write_go & is_ev;
      fw_nxt.mask       = write_go & is_mask;
      if (!(i_host.req & i_host.we)) begin
        fw_nxt.target = '0;
      end else if (is_vm) begin
        fw_nxt.target = offset[10:8];
      end else if (is_const) begin
        fw_nxt.target = offset[5:3];
      end else begin
        fw_nxt.target = offset[4:2];
      end
    end

    ino_tmr_reg #(
        .WIDTH      ($bits(filter_write_t)),
        .RESET_VALUE('0)
    ) u_host_filter (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (1'b1),
        .i_d    (fw_nxt),
        .o_q    (fw_r)
    );

    assign hw_filter_any = fw_r.vm | fw_r.const_low | fw_r.const_high | fw_r.ev | fw_r.mask;
    assign host_const_wr = fw_r.const_high;
    assign host_mask_wr  = fw_r.mask;
    assign host_ev_wr    = fw_r.ev;
    assign fact_const_wr = i_fact_const_wr;
    assign hw_target     = fw_r.target;

    // Staging, cleared by the store that takes it
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        vm_stage_r    <= '0;
        const_stage_r <= '0;
      end else begin
        if (hw_mu_r) begin
          vm_stage_r <= '0;
        end else if (fw_r.vm) begin
          for (int k = 0; k < TARGETS; k++) begin
            if (fw_r.target == TARGET_W'(k)) begin
              vm_stage_r[k] <= hw_data_r[VM_W-1:0];
            end
          end
        end
        if (fw_r.const_high) begin
          const_stage_r <= '0;
        end else if (fw_r.const_low) begin
          const_stage_r <= hw_data_r;
        end
      end
    end

    assign vm_stage    = vm_stage_r;
    assign const_stage = const_stage_r;
  end else begin : g_no_filter_host
    logic unused_filter;

    assign req_is_filter = 1'b0;
    assign hw_filter_any = 1'b0;
    assign host_const_wr = 1'b0;
    assign host_mask_wr = 1'b0;
    assign host_ev_wr = 1'b0;
    assign fact_const_wr = 1'b0;
    assign hw_target = '0;
    assign vm_stage = '0;
    assign const_stage = '0;

    assign unused_filter = ^{i_fact_const_wr, i_fact_const_target, i_fact_const_data, i_fact_vm_data};
  end

  logic hw_any;
  assign hw_any = hw_exp_r | hw_mu_r | hw_w_r | hw_filter_any;

  // ==========================================================================
  // W entry staging
  // ==========================================================================
  logic [         3:0][WM_W-1:0] stage_r;
  logic [         1:0]           hw_lane;
  logic                          hw_word_wr;
  logic [W_WORD_W-1:0]           hw_word;

  assign hw_lane    = hw_index_r[1:0];
  assign hw_word_wr = hw_w_r & ((hw_lane == 2'd3) || (hw_index_r == ENTRY_W'(T - 1)));

  // Lanes above the written one are zero in the last word of the triangle
  always_comb begin
    for (int l = 0; l < 4; l++) begin
      if (l == int'(hw_lane)) begin
        hw_word[WM_W*l+:WM_W] = hw_data_r[WM_W-1:0];
      end else if (l < int'(hw_lane)) begin
        hw_word[WM_W*l+:WM_W] = stage_r[l];
      end else begin
        hw_word[WM_W*l+:WM_W] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else if (hw_w_r) begin
      stage_r[hw_lane] <= hw_data_r[WM_W-1:0];
    end
  end

  // ==========================================================================
  // Upload and run steering
  // ==========================================================================
  // The first write of an upload takes the segment it was requested with, and
  // the rest of the upload follows the latched one
  logic                 fact_en;
  logic                 fact_write;
  logic                 upload_first;
  logic                 upload_end;
  logic [SEGMENT_W-1:0] host_seg;
  logic [SEGMENT_W-1:0] w_wr_seg;
  logic [SEGMENT_W-1:0] mu_wr_seg;
  logic                 w_wr_any;
  logic                 mu_wr_any;
  logic                 host_mu_store;

  assign host_mu_store = hw_mu_r | host_const_wr | const_clear;

  always_comb begin
    fact_en      = ~i_host_mode;
    fact_write   = fact_en & (i_fact_wr | i_fact_mu_wr | fact_const_wr);
    upload_first = hw_any & ~upload_open_r;
    upload_end   = i_upload_done & upload_open_r & i_host_mode;
    host_seg     = upload_open_r ? upload_seg_r : hw_r.seg;
    w_wr_any     = hw_word_wr | (fact_en & i_fact_wr);
    mu_wr_any    = host_mu_store | (fact_en & (i_fact_mu_wr | fact_const_wr));
    w_wr_seg     = hw_word_wr ? host_seg : i_fact_seg;
    mu_wr_seg    = host_mu_store ? host_seg : i_fact_seg;
  end

  always_comb begin
    host_exp_nxt    = hw_exp_r ? hw_data_r[WE_W-1:0] : host_exp_r;
    upload_open_nxt = upload_open_r & i_host_mode;
    upload_seg_nxt  = upload_first ? hw_r.seg : upload_seg_r;
    if (upload_first) begin
      upload_open_nxt = 1'b1;
    end
    if (upload_end) begin
      upload_open_nxt = 1'b0;
    end
  end

  // ==========================================================================
  // Constant clear
  // ==========================================================================
  // Host software of release 1.0 never writes the constant words, and the
  // walker would find their old contents uncorrectable and drop the half. So
  // an upload zeroes every constant that the host has not written yet, lowest
  // first, in the cycles after its first write that carry no host store.
  if (TARGETS > 0) begin : g_const_clear
    logic [TARGETS-1:0] clear_r;
    logic [TARGETS-1:0] clear_nxt;

    always_comb begin
      clear_target = '0;
      for (int k = TARGETS - 1; k >= 0; k--) begin
        if (clear_r[k]) begin
          clear_target = TARGET_W'(k);
        end
      end
    end

    assign const_clear = (clear_r != '0) & i_host_mode & ~hw_mu_r & ~host_const_wr;

    always_comb begin
      clear_nxt = clear_r;
      if (upload_first) begin
        clear_nxt = '1;
      end
      for (int k = 0; k < TARGETS; k++) begin
        if ((const_clear && (clear_target == TARGET_W'(k)))
            || (host_const_wr && (hw_target == TARGET_W'(k)))) begin
          clear_nxt[k] = 1'b0;
        end
      end
      if (!i_host_mode || upload_end) begin
        clear_nxt = '0;
      end
    end

    ino_tmr_reg #(
        .WIDTH      (TARGETS),
        .RESET_VALUE('0)
    ) u_const_clear (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (1'b1),
        .i_d    (clear_nxt),
        .o_q    (clear_r)
    );
  end else begin : g_no_const_clear
    assign const_clear  = 1'b0;
    assign clear_target = '0;
  end

  // Write addresses, triplicated like the write enables
  logic [     W_AW-1:0] w_wr_addr_nxt;
  logic [MU_RAM_AW-1:0] mu_wr_addr_nxt;
  logic [     W_AW-1:0] w_wr_addr_r;
  logic [MU_RAM_AW-1:0] mu_wr_addr_r;
  logic [ W_WORD_W-1:0] w_wr_data_r;
  logic [MU_DATA_W-1:0] mu_wr_data_r;
  logic [MU_DATA_W-1:0] mu_wr_data_nxt;

  assign w_wr_addr_nxt = hw_word_wr ? W_AW'(hw_index_r[ENTRY_W-1:2]) : i_fact_w_addr;

  // Constant k is stored in word D + k of the mu RAM
  if (TARGETS > 0) begin : g_word_write
    logic [MF_CONST_W-1:0] host_const;

    assign host_const = {hw_data_r, const_stage};

    always_comb begin
      if (hw_mu_r) begin
        mu_wr_addr_nxt = MU_RAM_AW'(hw_index_r[MU_AW-1:0]);
        mu_wr_data_nxt = MU_DATA_W'({vm_stage, hw_data_r});
      end else if (host_const_wr) begin
        mu_wr_addr_nxt = MU_RAM_AW'(DET_BANDS) + MU_RAM_AW'(hw_target);
        mu_wr_data_nxt = MU_DATA_W'(host_const);
      end else if (const_clear) begin
        mu_wr_addr_nxt = MU_RAM_AW'(DET_BANDS) + MU_RAM_AW'(clear_target);
        mu_wr_data_nxt = '0;
      end else if (fact_const_wr) begin
        mu_wr_addr_nxt = MU_RAM_AW'(DET_BANDS) + MU_RAM_AW'(i_fact_const_target);
        mu_wr_data_nxt = MU_DATA_W'(i_fact_const_data);
      end else begin
        mu_wr_addr_nxt = MU_RAM_AW'(i_fact_mu_addr[MU_AW-1:0]);
        mu_wr_data_nxt = MU_DATA_W'({i_fact_vm_data, i_fact_mu_data});
      end
    end
  end else begin : g_band_write
    logic unused_stage;

    assign unused_stage   = ^{vm_stage, const_stage, clear_target};
    assign mu_wr_addr_nxt = hw_mu_r ? hw_index_r[MU_AW-1:0] : i_fact_mu_addr[MU_AW-1:0];
    assign mu_wr_data_nxt = hw_mu_r ? hw_data_r : i_fact_mu_data;
  end

  ino_tmr_reg #(
      .WIDTH      (W_AW + MU_RAM_AW),
      .RESET_VALUE('0)
  ) u_write_addr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    ({w_wr_addr_nxt, mu_wr_addr_nxt}),
      .o_q    ({w_wr_addr_r, mu_wr_addr_r})
  );

  always_ff @(posedge i_clk) begin
    if (hw_word_wr) begin
      w_wr_data_r <= hw_word;
    end else begin
      w_wr_data_r <= i_fact_w_data;
    end
    mu_wr_data_r <= mu_wr_data_nxt;
  end

  // ==========================================================================
  // Segments
  // ==========================================================================
  logic [SEGMENTS-1:0]                                  w_rd_seg;
  logic [SEGMENTS-1:0]                                  mu_rd_seg;
  logic [SEGMENTS-1:0]                                  in_use;
  logic [SEGMENTS-1:0]                                  seg_w_ok;
  logic [SEGMENTS-1:0][         W_WORD_W-1:0]           seg_w_rdata;
  logic [SEGMENTS-1:0]                                  seg_mu_ok;
  logic [SEGMENTS-1:0][             MU_W-1:0]           seg_mu_rdata;
  logic [SEGMENTS-1:0]                                  seg_active;
  logic [SEGMENTS-1:0]                                  seg_valid;
  logic [SEGMENTS-1:0]                                  seg_host;
  logic [SEGMENTS-1:0]                                  seg_stale;
  logic [SEGMENTS-1:0][         WINDOW_W-1:0]           seg_window;
  logic [SEGMENTS-1:0][             WE_W-1:0]           seg_exp;
  logic [SEGMENTS-1:0]                                  seg_pending;
  logic [SEGMENTS-1:0]                                  const_rd_seg;
  logic [SEGMENTS-1:0][TARGET_SLOTS*VM_W-1:0]           seg_vm_rdata;
  logic [SEGMENTS-1:0]                                  seg_const_ok;
  logic [SEGMENTS-1:0][       MF_CONST_W-1:0]           seg_const_rdata;
  logic [SEGMENTS-1:0][     TARGET_SLOTS-1:0]           seg_mask;
  logic [SEGMENTS-1:0][     TARGET_SLOTS-1:0][EV_W-1:0] seg_ev;
  logic [SEGMENTS-1:0][         MF_GEN_W-1:0]           seg_gen;

  for (genvar g = 0; g < SEGMENTS; g++) begin : g_seg
    localparam logic [SEGMENT_W-1:0] SEG_ID = SEGMENT_W'(g);

    assign w_rd_seg[g] = i_w_rd & i_seg.score_mask[g];
    assign mu_rd_seg[g] = i_mu_rd & i_seg.feed_mask[g];
    assign const_rd_seg[g] = i_const_rd & i_seg.feed_mask[g];
    if (g == 0) begin : g_first
      assign in_use[g] = 1'b1;
    end else begin : g_other
      assign in_use[g] = (SEG_ID <= i_seg.last_seg);
    end

    ino_coef_seg #(
        .DET_BANDS(DET_BANDS),
        .SEG      (g),
        .TARGETS  (TARGETS)
    ) u_seg (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_line_start(i_sched.line_start),
        .i_block_first(i_ctx.block_first),
        .i_restart(i_ctx.line.restart),
        .i_mode_change(i_ctx.line.mode_change),
        .i_new_mode(i_ctx.line.segmented),
        .i_seg_restart(i_seg.seg_restart[g]),
        .i_in_use(in_use[g]),
        .i_w_rd(w_rd_seg[g]),
        .i_w_addr(i_w_addr),
        .o_w_ok(seg_w_ok[g]),
        .o_w_rdata(seg_w_rdata[g]),
        .i_mu_rd(mu_rd_seg[g]),
        .i_mu_addr(i_mu_addr[MU_AW-1:0]),
        .o_mu_ok(seg_mu_ok[g]),
        .o_mu_rdata(seg_mu_rdata[g]),
        .o_vm_rdata(seg_vm_rdata[g]),
        .i_const_rd(const_rd_seg[g]),
        .i_const_target(i_const_target),
        .o_const_ok(seg_const_ok[g]),
        .o_const_rdata(seg_const_rdata[g]),
        .i_w_wr(w_wr_any & (w_wr_seg == SEG_ID)),
        .i_mu_wr(mu_wr_any & (mu_wr_seg == SEG_ID)),
        .i_w_wr_addr(w_wr_addr_r),
        .i_w_wr_data(w_wr_data_r),
        .i_mu_wr_addr(mu_wr_addr_r),
        .i_mu_wr_data(mu_wr_data_r),
        .i_open((upload_first & (host_seg == SEG_ID)) | (fact_write & (i_fact_seg == SEG_ID))),
        .i_upload_done(upload_end & (upload_seg_r == SEG_ID)),
        .i_upload_exp(host_exp_r),
        .i_upload_mode(i_segmented_cfg),
        .i_fact_done(fact_en & i_fact_done & (i_fact_seg == SEG_ID)),
        .i_fact_exp(i_fact_exp),
        .i_fact_window(i_fact_window),
        .i_fact_fail(fact_en & i_fact_fail & (i_fact_seg == SEG_ID)),
        .i_host_mask_wr(host_mask_wr & (host_seg == SEG_ID)),
        .i_host_mask(hw_data_r[TARGET_SLOTS-1:0]),
        .i_host_ev_wr(host_ev_wr & (host_seg == SEG_ID)),
        .i_host_target(hw_target),
        .i_host_ev(hw_data_r[EV_W-1:0]),
        .i_fact_mask(i_fact_mask),
        .i_fact_ev(i_fact_ev),
        .i_fact_gen(i_fact_gen),
        .o_active(seg_active[g]),
        .o_valid(seg_valid[g]),
        .o_host(seg_host[g]),
        .o_stale(seg_stale[g]),
        .o_window(seg_window[g]),
        .o_exp(seg_exp[g]),
        .o_pending(seg_pending[g]),
        .o_target_mask(seg_mask[g]),
        .o_ev(seg_ev[g]),
        .o_gen(seg_gen[g]),
        .o_evt(o_evt[4*g+:4])
    );
  end

  // ==========================================================================
  // Read return
  // ==========================================================================
  // Only one segment returns data in a cycle, so the words are ORed
  always_comb begin
    o_w_rdata     = '0;
    o_mu_rdata    = '0;
    o_vm_rdata    = '0;
    o_const_rdata = '0;
    for (int g = 0; g < SEGMENTS; g++) begin
      o_w_rdata     = o_w_rdata | seg_w_rdata[g];
      o_mu_rdata    = o_mu_rdata | seg_mu_rdata[g];
      o_vm_rdata    = o_vm_rdata | seg_vm_rdata[g];
      o_const_rdata = o_const_rdata | seg_const_rdata[g];
    end
  end

  assign o_w_ok     = |seg_w_ok;
  assign o_mu_ok    = |seg_mu_ok;
  assign o_const_ok = |seg_const_ok;

  // The exponent follows the segment of the W reads by the read latency, so
  // it is valid with the data of every W read
  logic [EDAC_RD_LAT-1:0][SEGMENT_W-1:0] exp_seg_nxt;
  logic [EDAC_RD_LAT-1:0][SEGMENT_W-1:0] exp_seg_r;
  logic [  SEGMENT_W-1:0]                exp_seg;

  always_comb begin
    exp_seg_nxt[0] = i_seg.score_seg;
    for (int s = 1; s < EDAC_RD_LAT; s++) begin
      exp_seg_nxt[s] = exp_seg_r[s-1];
    end
  end

  ino_tmr_reg #(
      .WIDTH      (EDAC_RD_LAT * SEGMENT_W),
      .RESET_VALUE('0)
  ) u_exp_seg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (exp_seg_nxt),
      .o_q    (exp_seg_r)
  );

  assign exp_seg = exp_seg_r[EDAC_RD_LAT-1];

  always_comb begin
    o_w_exp       = '0;
    o_target_mask = '0;
    o_ev          = '0;
    o_gen         = '0;
    for (int g = 0; g < SEGMENTS; g++) begin
      if (exp_seg == SEGMENT_W'(g)) begin
        o_w_exp       = seg_exp[g];
        o_target_mask = seg_mask[g];
        o_ev          = seg_ev[g];
        o_gen         = seg_gen[g];
      end
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================
  assign o_active_valid  = seg_valid[0];
  assign o_active_host   = seg_host[0];
  assign o_active_stale  = seg_stale[0];
  assign o_active_window = seg_window[0];
  assign o_active_bank   = seg_active[0];
  assign o_pending       = seg_pending[0];
  assign o_upload_open   = upload_open_r;

  always_comb begin
    o_seg_valid   = '0;
    o_seg_host    = '0;
    o_seg_stale   = '0;
    o_seg_pending = '0;
    o_seg_bank    = '0;
    o_seg_window  = '0;
    for (int g = 0; g < SEGMENTS; g++) begin
      o_seg_valid[g]   = seg_valid[g];
      o_seg_host[g]    = seg_host[g];
      o_seg_stale[g]   = seg_stale[g];
      o_seg_pending[g] = seg_pending[g];
      o_seg_bank[g]    = seg_active[g];
      o_seg_window[g]  = seg_window[g];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (SEGMENTS >= 1 && SEGMENTS <= MAX_SEGMENTS)
    else $fatal(1, "ino_coef_bank: SEGMENTS out of range");
  end

  a_w_read_one_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_w_rd |-> $onehot(w_rd_seg))
  else $error("W read outside the segments of the build");

  a_mu_read_one_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mu_rd |-> $onehot(mu_rd_seg))
  else $error("mu read outside the segments of the build");

  a_return_one_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      seg_w_ok
  ) && $onehot0(
      seg_mu_ok
  ) && $onehot0(
      seg_const_ok
  ))
  else $error("read data from two segments in one cycle");

  a_const_read_one_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_const_rd |-> $onehot(const_rd_seg))
  else $error("constant read outside the segments of the build");

  a_host_or_run_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(hw_any && fact_en && (i_fact_wr || i_fact_mu_wr || fact_const_wr)))
  else $error("host and run write in one cycle");

  a_upload_seg_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    upload_first |-> (int'(hw_r.seg) < SEGMENTS))
  else $error("upload to a segment outside the build");

  a_upload_seg_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n ##1 upload_open_r && $past(
      upload_open_r
  ) |-> $stable(
      upload_seg_r
  ))
  else $error("latched upload segment changed while the upload is open");

  a_fact_seg_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fact_en && (i_fact_wr || i_fact_mu_wr || fact_const_wr || i_fact_done || i_fact_fail)
    |-> (int'(i_fact_seg) < SEGMENTS))
  else $error("run result for a segment outside the build");
`endif

endmodule
