// ============================================================================
// ino_coef_bank.sv : ping-pong W and mu banks with host upload
// ============================================================================

module ino_coef_bank
  import ino_pkg::*;
#(
  parameter int DET_BANDS = 64,
  localparam int W_WORDS  = w_words(DET_BANDS),
  localparam int W_AW     = $clog2(W_WORDS)
) (
  input  logic                i_clk,
  input  logic                i_rst_n,
  input  sched_t              i_sched,
  input  seq_ctx_t            i_ctx,

  // Score engine
  input  logic                i_w_rd,
  input  logic [W_AW-1:0]     i_w_addr,
  output logic [W_WORD_W-1:0] o_w_rdata,
  output logic                o_w_ok,
  output logic [WE_W-1:0]     o_w_exp,

  // Feed
  input  logic                i_mu_rd,
  input  logic [5:0]          i_mu_addr,
  output logic [MU_W-1:0]     o_mu_rdata,
  output logic                o_mu_ok,

  // Host upload
  input  logic                i_host_mode,
  input  logic                i_upload_done,
  input  host_req_t           i_host,
  output host_rsp_t           o_host,

  // Factorization engine
  input  logic                i_fact_wr,
  input  logic [W_AW-1:0]     i_fact_w_addr,
  input  logic [W_WORD_W-1:0] i_fact_w_data,
  input  logic                i_fact_mu_wr,
  input  logic [5:0]          i_fact_mu_addr,
  input  logic [MU_W-1:0]     i_fact_mu_data,
  input  logic                i_fact_done,
  input  logic [WE_W-1:0]     i_fact_exp,
  input  logic [7:0]          i_fact_window,
  input  logic                i_fact_fail,

  // Status
  output logic                o_active_valid,
  output logic                o_active_host,
  output logic                o_active_stale,
  output logic [7:0]          o_active_window,
  output logic                o_active_bank,
  output logic                o_pending,
  output logic                o_upload_open,

  // Memory events: W bank 0, W bank 1, mu bank 0, mu bank 1
  output edac_evt_t [3:0]     o_evt
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int BANKS     = 2;
  localparam int T         = tri_entries(DET_BANDS);
  localparam int MU_AW     = $clog2(DET_BANDS);
  localparam int ENTRY_W   = 12;
  localparam int WINDOW_W  = 8;

  localparam logic [1:0] WIN_MU = 2'b01;
  localparam logic [1:0] WIN_W  = 2'b10;

  // ==========================================================================
  // Bank control state (TMR)
  // ==========================================================================
  logic                          active_r;
  logic                          active_nxt;
  logic                          upload_open_r;
  logic                          upload_open_nxt;
  logic [WE_W-1:0]               host_exp_r;
  logic [WE_W-1:0]               host_exp_nxt;

  logic [BANKS-1:0]              valid_r;
  logic [BANKS-1:0]              valid_nxt;
  logic [BANKS-1:0]              host_r;
  logic [BANKS-1:0]              host_nxt;
  logic [BANKS-1:0]              pending_r;
  logic [BANKS-1:0]              pending_nxt;
  logic [BANKS-1:0]              stale_r;
  logic [BANKS-1:0]              stale_nxt;
  logic [BANKS-1:0][WE_W-1:0]    exp_r;
  logic [BANKS-1:0][WE_W-1:0]    exp_nxt;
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

  // ==========================================================================
  // Swap and write target
  // ==========================================================================
  logic                 restart_now;
  logic [BANKS-1:0]     pending_kept;
  logic                 swap;
  logic                 act_now;
  logic                 idle_now;
  logic                 fact_en;

  // A restart drops on-board results before the swap looks at them
  always_comb begin
    restart_now = i_sched.line_start & i_ctx.line.restart;
    for (int b = 0; b < BANKS; b++) begin
      pending_kept[b] = pending_r[b] & ~(restart_now & ~host_r[b]);
    end
    swap     = i_sched.line_start & i_ctx.block_first & pending_kept[~active_r];
    act_now  = active_r ^ swap;
    idle_now = ~act_now;
    fact_en  = ~i_host_mode;
  end

  // ==========================================================================
  // Host request decode
  // ==========================================================================
  logic                 req_is_exp;
  logic                 req_is_mu;
  logic                 req_is_w;
  logic [ENTRY_W-1:0]   req_index;
  logic                 req_ok;

  always_comb begin
    req_index  = i_host.addr[ENTRY_W+1:2];
    req_is_exp = i_host.addr == '0;
    req_is_mu  = (i_host.addr[15:14] == WIN_MU) && (i_host.addr[1:0] == 2'b00)
                 && (req_index < ENTRY_W'(DET_BANDS));
    req_is_w   = (i_host.addr[15:14] == WIN_W) && (i_host.addr[1:0] == 2'b00)
                 && (req_index < ENTRY_W'(T));
    if (i_host.we) begin
      req_ok = i_host_mode & (req_is_exp | req_is_mu | req_is_w);
    end else begin
      req_ok = req_is_exp;
    end
  end

  // Accepted write, applied in the cycle after the request. The kind and
  // index decide whether and where a host word is written, so they are
  // triplicated.
  typedef struct packed {
    logic               exp;
    logic               mu;
    logic               w;
    logic [ENTRY_W-1:0] index;
  } host_write_t;

  host_write_t          hw_nxt;
  host_write_t          hw_r;
  logic                 hw_exp_r;
  logic                 hw_mu_r;
  logic                 hw_w_r;
  logic [ENTRY_W-1:0]   hw_index_r;
  logic [AXIL_DATA_W-1:0] hw_data_r;
  host_rsp_t            rsp_r;

  // The index is cleared without a host write, so the copies never take an
  // idle request's unknown address, which would break their agreement check
  // in simulation
  always_comb begin
    hw_nxt.exp   = i_host.req & i_host.we & req_ok & req_is_exp;
    hw_nxt.mu    = i_host.req & i_host.we & req_ok & req_is_mu;
    hw_nxt.w     = i_host.req & i_host.we & req_ok & req_is_w;
    hw_nxt.index = (i_host.req & i_host.we) ? req_index : '0;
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
      hw_data_r  <= '0;
      rsp_r      <= '0;
    end else begin
      hw_data_r  <= i_host.wdata;
      rsp_r.ack  <= i_host.req;
      rsp_r.err  <= i_host.req & ~req_ok;
      rsp_r.rdata <= (i_host.req & ~i_host.we & req_ok)
                     ? AXIL_DATA_W'(host_exp_r) : '0;
    end
  end

  assign o_host = rsp_r;

  logic                 hw_any;
  assign hw_any = hw_exp_r | hw_mu_r | hw_w_r;

  // ==========================================================================
  // W entry staging
  // ==========================================================================
  logic [3:0][WM_W-1:0] stage_r;
  logic [1:0]           hw_lane;
  logic                 hw_word_wr;
  logic [W_WORD_W-1:0]  hw_word;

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
  // Bank control next state
  // ==========================================================================
  logic [BANKS-1:0]     dbl;
  logic                 fact_write;
  logic                 upload_first;

  assign fact_write   = fact_en & (i_fact_wr | i_fact_mu_wr);
  assign upload_first = hw_any & ~upload_open_r;

  always_comb begin
    valid_nxt       = valid_r;
    host_nxt        = host_r;
    pending_nxt     = pending_kept;
    stale_nxt       = stale_r;
    exp_nxt         = exp_r;
    window_nxt      = window_r;
    host_exp_nxt    = hw_exp_r ? hw_data_r[WE_W-1:0] : host_exp_r;
    upload_open_nxt = upload_open_r & i_host_mode;
    active_nxt      = act_now;

    // Restart
    for (int b = 0; b < BANKS; b++) begin
      if (restart_now && !host_r[b]) begin
        valid_nxt[b] = 1'b0;
      end
    end

    // Swap
    if (swap) begin
      pending_nxt[act_now] = 1'b0;
    end

    // Upload opens or on-board run writes
    if (upload_first || fact_write) begin
      valid_nxt[idle_now]   = 1'b0;
      pending_nxt[idle_now] = 1'b0;
    end
    if (upload_first) begin
      upload_open_nxt = 1'b1;
    end

    // Upload or run complete
    if (i_upload_done && upload_open_r && i_host_mode) begin
      valid_nxt[idle_now]   = 1'b1;
      pending_nxt[idle_now] = 1'b1;
      host_nxt[idle_now]    = 1'b1;
      stale_nxt[idle_now]   = 1'b0;
      exp_nxt[idle_now]     = host_exp_r;
      window_nxt[idle_now]  = '0;
      upload_open_nxt       = 1'b0;
    end else if (fact_en && i_fact_done) begin
      valid_nxt[idle_now]   = 1'b1;
      pending_nxt[idle_now] = 1'b1;
      host_nxt[idle_now]    = 1'b0;
      stale_nxt[idle_now]   = 1'b0;
      exp_nxt[idle_now]     = i_fact_exp;
      window_nxt[idle_now]  = i_fact_window;
    end

    // Failed run: the active coefficients are now stale
    if (fact_en && i_fact_fail) begin
      valid_nxt[idle_now]   = 1'b0;
      pending_nxt[idle_now] = 1'b0;
      stale_nxt[act_now]    = 1'b1;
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
  // Banks
  // ==========================================================================
  logic [BANKS-1:0]                w_req;
  logic [BANKS-1:0]                w_we;
  logic [BANKS-1:0][W_AW-1:0]      w_addr;
  logic [BANKS-1:0][W_WORD_W-1:0]  w_wdata;
  logic [BANKS-1:0][W_WORD_W-1:0]  w_rdata;
  logic [BANKS-1:0]                w_rerr;
  logic [BANKS-1:0]                w_sweep_dbl;
  logic [BANKS-1:0]                mu_req;
  logic [BANKS-1:0]                mu_we;
  logic [BANKS-1:0][MU_AW-1:0]     mu_addr;
  logic [BANKS-1:0][MU_W-1:0]      mu_wdata;
  logic [BANKS-1:0][MU_W-1:0]      mu_rdata;
  logic [BANKS-1:0]                mu_rerr;
  logic [BANKS-1:0]                mu_sweep_dbl;

  logic                            w_rd_go;
  logic                            mu_rd_go;
  logic [1:0]                      w_rd_pipe_r;
  logic [1:0]                      w_bank_pipe_r;
  logic [1:0]                      mu_rd_pipe_r;
  logic [1:0]                      mu_bank_pipe_r;

  // Reads go to the active bank only while it holds valid coefficients
  assign w_rd_go  = i_w_rd & valid_r[act_now];
  assign mu_rd_go = i_mu_rd & valid_r[act_now];

  // ==========================================================================
  // Registered bank requests
  // ==========================================================================
  // Owner writes land one cycle after the idle bank is chosen, and the read
  // selects are taken from the next state, so every RAM request leaves flops.
  // Only the mu read in a swap cycle needs the swap, which is formed from
  // the line start and two precomputed flags.
  localparam int SEL_W = 4 * BANKS + 2;

  logic [BANKS-1:0]          w_wr_nxt;
  logic [BANKS-1:0]          mu_wr_nxt;
  logic [BANKS-1:0]          read_sel_nxt;
  logic [BANKS-1:0]          swap_sel_nxt;
  logic                      swap_plain_nxt;
  logic                      swap_restart_nxt;
  logic [BANKS-1:0]          w_wr_r;
  logic [BANKS-1:0]          mu_wr_r;
  logic [BANKS-1:0]          read_sel_r;
  logic [BANKS-1:0]          swap_sel_r;
  logic                      swap_plain_r;
  logic                      swap_restart_r;
  logic [W_AW-1:0]           w_wr_addr_r;
  logic [W_WORD_W-1:0]       w_wr_data_r;
  logic [MU_AW-1:0]          mu_wr_addr_r;
  logic [MU_W-1:0]           mu_wr_data_r;
  logic                      swap_early;
  logic [BANKS-1:0]          mu_sel;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      w_wr_nxt[b]     = (1'(b) == idle_now) & (hw_word_wr | (fact_en & i_fact_wr));
      mu_wr_nxt[b]    = (1'(b) == idle_now) & (hw_mu_r | (fact_en & i_fact_mu_wr));
      read_sel_nxt[b] = (1'(b) == active_nxt) & valid_nxt[b];
      swap_sel_nxt[b] = (1'(b) != active_nxt) & valid_nxt[b];
    end
    swap_plain_nxt   = pending_nxt[~active_nxt];
    swap_restart_nxt = pending_nxt[~active_nxt] & host_nxt[~active_nxt];
  end

  ino_tmr_reg #(
    .WIDTH      (SEL_W),
    .RESET_VALUE('0)
  ) u_request (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_en   (1'b1),
    .i_d    ({w_wr_nxt, mu_wr_nxt, read_sel_nxt, swap_sel_nxt, swap_plain_nxt, swap_restart_nxt}),
    .o_q    ({w_wr_r, mu_wr_r, read_sel_r, swap_sel_r, swap_plain_r, swap_restart_r})
  );

  // Write addresses, triplicated like the write enables
  logic [W_AW-1:0]  w_wr_addr_nxt;
  logic [MU_AW-1:0] mu_wr_addr_nxt;

  assign w_wr_addr_nxt  = hw_word_wr ? W_AW'(hw_index_r[ENTRY_W-1:2]) : i_fact_w_addr;
  assign mu_wr_addr_nxt = hw_mu_r ? hw_index_r[MU_AW-1:0] : i_fact_mu_addr[MU_AW-1:0];

  ino_tmr_reg #(
    .WIDTH      (W_AW + MU_AW),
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
    if (hw_mu_r) begin
      mu_wr_data_r <= hw_data_r;
    end else begin
      mu_wr_data_r <= i_fact_mu_data;
    end
  end

  // Swap of this cycle, from flags registered one cycle ahead
  always_comb begin
    swap_early = i_sched.line_start & i_ctx.block_first
                 & (i_ctx.line.restart ? swap_restart_r : swap_plain_r);
    mu_sel     = swap_early ? swap_sel_r : read_sel_r;
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank

    // Owner access
    always_comb begin
      w_we[b]     = w_wr_r[b];
      w_req[b]    = w_wr_r[b] | (i_w_rd & read_sel_r[b]);
      mu_we[b]    = mu_wr_r[b];
      mu_req[b]   = mu_wr_r[b] | (i_mu_rd & mu_sel[b]);
      w_addr[b]   = w_wr_r[b] ? w_wr_addr_r : i_w_addr;
      w_wdata[b]  = w_wr_data_r;
      mu_addr[b]  = mu_wr_r[b] ? mu_wr_addr_r : i_mu_addr[MU_AW-1:0];
      mu_wdata[b] = mu_wr_data_r;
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

    // Memories, swept while the bank is valid
    ino_edac_ram #(
      .WORDS     (W_WORDS),
      .DATA_W    (W_WORD_W),
      .MEM       (MEM_WBANK),
      .INST      (b),
      .WRITE_BACK(1),
      .SWEEP     (1)
    ) u_w_ram (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (w_req[b]),
      .i_we       (w_we[b]),
      .i_addr     (w_addr[b]),
      .i_wdata    (w_wdata[b]),
      .i_free     (~w_req[b]),
      .i_sweep_en (valid_r[b]),
      .i_sweep_last (addr_bits(W_WORDS)'(W_WORDS - 1)),
      .o_rvalid   (),
      .o_rdata    (w_rdata[b]),
      .o_rerr     (w_rerr[b]),
      .o_evt      (o_evt[b]),
      .o_sweep_dbl(w_sweep_dbl[b])
    );

    ino_edac_ram #(
      .WORDS     (DET_BANDS),
      .DATA_W    (MU_W),
      .MEM       (MEM_MUBANK),
      .INST      (b),
      .WRITE_BACK(1),
      .SWEEP     (1)
    ) u_mu_ram (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (mu_req[b]),
      .i_we       (mu_we[b]),
      .i_addr     (mu_addr[b]),
      .i_wdata    (mu_wdata[b]),
      .i_free     (~mu_req[b]),
      .i_sweep_en (valid_r[b]),
      .i_sweep_last (addr_bits(DET_BANDS)'(DET_BANDS - 1)),
      .o_rvalid   (),
      .o_rdata    (mu_rdata[b]),
      .o_rerr     (mu_rerr[b]),
      .o_evt      (o_evt[BANKS+b]),
      .o_sweep_dbl(mu_sweep_dbl[b])
    );

    // Owner reads carry their bank, so a late error lands on the right one
    assign dbl[b] = (w_rd_pipe_r[1] & (w_bank_pipe_r[1] == 1'(b)) & w_rerr[b])
                    | (mu_rd_pipe_r[1] & (mu_bank_pipe_r[1] == 1'(b)) & mu_rerr[b])
                    | (valid_r[b] & (w_sweep_dbl[b] | mu_sweep_dbl[b]));
  end

  // ==========================================================================
  // Read return
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_rd_pipe_r    <= '0;
      w_bank_pipe_r  <= '0;
      mu_rd_pipe_r   <= '0;
      mu_bank_pipe_r <= '0;
    end else begin
      w_rd_pipe_r    <= {w_rd_pipe_r[0], w_rd_go};
      w_bank_pipe_r  <= {w_bank_pipe_r[0], act_now};
      mu_rd_pipe_r   <= {mu_rd_pipe_r[0], mu_rd_go};
      mu_bank_pipe_r <= {mu_bank_pipe_r[0], act_now};
    end
  end

  // A word is good only if its bank is still valid when the data returns
  logic w_bank_ret;
  logic mu_bank_ret;

  assign w_bank_ret  = w_bank_pipe_r[1];
  assign mu_bank_ret = mu_bank_pipe_r[1];
  assign o_w_ok      = w_rd_pipe_r[1] & valid_r[w_bank_ret] & ~w_rerr[w_bank_ret];
  assign o_mu_ok     = mu_rd_pipe_r[1] & valid_r[mu_bank_ret] & ~mu_rerr[mu_bank_ret];
  assign o_w_rdata   = o_w_ok ? w_rdata[w_bank_ret] : '0;
  assign o_mu_rdata  = o_mu_ok ? mu_rdata[mu_bank_ret] : '0;
  assign o_w_exp     = exp_r[active_r];

  // ==========================================================================
  // Status
  // ==========================================================================
  assign o_active_valid  = valid_r[active_r];
  assign o_active_host   = host_r[active_r];
  assign o_active_stale  = stale_r[active_r];
  assign o_active_window = valid_r[active_r] ? window_r[active_r] : '0;
  assign o_active_bank   = active_r;
  assign o_pending       = pending_r[~active_r];
  assign o_upload_open   = upload_open_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_swap_at_block_start : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (active_r != $past(active_r)) |-> $past(i_sched.line_start & i_ctx.block_first))
  else $error("bank swap outside the first line start of a block");

  a_swap_needs_pending : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    swap |-> pending_r[~active_r])
  else $error("bank swap without a pending bank");

  a_active_not_written : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !w_we[act_now] && !mu_we[act_now])
  else $error("write to the active bank");

  a_swap_early : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    swap_early == swap)
  else $error("registered swap flags disagree with the swap");

  a_w_read_select : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_w_rd |-> !swap && (read_sel_r == (valid_r[act_now] ? BANKS'(1) << act_now : '0)))
  else $error("W read select disagrees with the active bank");

  a_mu_read_select : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mu_rd |-> (mu_sel == (valid_r[act_now] ? BANKS'(1) << act_now : '0)))
  else $error("mu read select disagrees with the active bank");

  a_one_owner : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_w_rd && (w_wr_r & read_sel_r) != '0) && !(i_mu_rd && (mu_wr_r & mu_sel) != '0))
  else $error("owner read and write in one bank cycle");

endmodule
