// ============================================================================
// ino_stat_ring.sv : block statistics entries and window read-out
// ============================================================================

module ino_stat_ring
  import ino_pkg::*;
#(
    parameter  int DET_BANDS     = 64,
    parameter  int WINDOW_BLOCKS = 8,
    parameter  int BLOCK_LINES   = 8,
    localparam int RING_WORDS    = ring_words(DET_BANDS),
    localparam int RING_AW       = $clog2(RING_WORDS),
    localparam int ENTRIES       = WINDOW_BLOCKS + 2,
    localparam int COUNT_W       = $clog2(MAX_BLOCK_LINES * MAX_PIXELS + 1),
    localparam int WIN_W         = STAT_W + 4
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  sched_t                                       i_sched,
    input  seq_ctx_t                                     i_ctx,
    // scatter pair access
    input  logic                                         i_scat_rd,
    input  logic                                         i_scat_rd_sel,
    input  logic      [          RING_AW-1:0]            i_scat_rd_addr,
    output logic      [      RING_WORD_W-1:0]            o_scat_rdata,
    input  logic                                         i_scat_wr,
    input  logic                                         i_scat_wr_sel,
    input  logic      [          RING_AW-1:0]            i_scat_wr_addr,
    input  logic      [      RING_WORD_W-1:0]            i_scat_wr_data,
    input  logic                                         i_block_done,
    input  logic                                         i_block_sel,
    input  logic      [          COUNT_W-1:0]            i_block_count,
    // window read-out
    input  logic                                         i_win_start,
    input  logic                                         i_win_rd,
    input  logic      [          RING_AW-1:0]            i_win_addr,
    output logic                                         o_win_valid,
    output logic      [       STAT_LANES-1:0][WIN_W-1:0] o_win_data,
    output logic                                         o_win_err,
    output logic      [                 31:0]            o_win_count,
    output logic      [MAX_WINDOW_BLOCKS-1:0]            o_win_mask,
    output logic      [                  3:0]            o_win_blocks,
    // diagnostic window
    input  host_req_t                                    i_host_req,
    output host_rsp_t                                    o_host_rsp,
    // EDAC events
    output edac_evt_t [          ENTRIES-1:0]            o_evt
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int WIN_TREE_STAGES = $clog2(MAX_RING_ENTRIES);
  localparam int WIN_LEAVES = 1 << WIN_TREE_STAGES;
  // Window data follows i_win_rd by this many cycles
  localparam int WIN_RD_LAT = EDAC_RD_LAT + 1 + WIN_TREE_STAGES;

  localparam logic [15:0] ADDR_TABLE = 16'h0000;
  localparam logic [15:0] ADDR_COUNT = 16'h0040;
  localparam logic [15:0] ADDR_DIAG_SEL = 16'h0100;
  localparam logic [15:0] ADDR_DIAG_STATUS = 16'h0104;
  localparam logic [15:0] ADDR_DIAG_DATA = 16'h0108;
  localparam int DIAG_PIECES = RING_WORD_W / AXIL_DATA_W;

  typedef enum logic [1:0] {
    ENTRY_FREE     = 2'd0,
    ENTRY_ACCUM    = 2'd1,
    ENTRY_COMPLETE = 2'd2,
    ENTRY_DEAD     = 2'd3
  } entry_state_e;

  typedef struct packed {
    entry_state_e       state;
    logic [EPOCH_W-1:0] epoch;
    logic [BLOCK_W-1:0] block;
    logic [COUNT_W-1:0] count;
  } entry_t;

  typedef struct packed {
    logic               valid;
    logic               dead;
    logic [ENTRY_W-1:0] first;
    logic [ENTRY_W-1:0] second;
  } pair_t;

  typedef struct packed {
    logic [BLOCK_W-1:0] block_prev;
    logic [ENTRIES-1:0] same_window;
    logic [ENTRIES-1:0] next_window;
  } window_t;

  typedef struct packed {
    logic [ENTRIES-1:0] live;
    logic [BLOCK_W-1:0] block;
  } snap_t;

  // ==========================================================================
  // Entry table, pair and epoch (TMR)
  // ==========================================================================
  entry_t [ENTRIES-1:0] entry_r;
  entry_t [ENTRIES-1:0] entry_nxt;
  pair_t                pair_r;
  pair_t                pair_nxt;
  logic   [EPOCH_W-1:0] epoch_r;
  logic   [EPOCH_W-1:0] epoch_nxt;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_table
    ino_tmr_reg #(
        .WIDTH      ($bits(entry_t)),
        .RESET_VALUE('0)
    ) u_entry_reg (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (1'b1),
        .i_d    (entry_nxt[e]),
        .o_q    (entry_r[e])
    );
  end

  ino_tmr_reg #(
      .WIDTH      ($bits(pair_t)),
      .RESET_VALUE('0)
  ) u_pair_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (pair_nxt),
      .o_q    (pair_r)
  );

  ino_tmr_reg #(
      .WIDTH      (EPOCH_W),
      .RESET_VALUE('0)
  ) u_epoch_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (epoch_nxt),
      .o_q    (epoch_r)
  );

  // ==========================================================================
  // RAM side signals
  // ==========================================================================
  logic    [ENTRIES-1:0]                  ram_req;
  logic    [ENTRIES-1:0]                  ram_we;
  logic    [ENTRIES-1:0][    RING_AW-1:0] ram_addr;
  logic    [ENTRIES-1:0]                  ram_rvalid;
  logic    [ENTRIES-1:0][RING_WORD_W-1:0] ram_rdata;
  logic    [ENTRIES-1:0]                  ram_rerr;
  logic    [ENTRIES-1:0]                  ram_sweep_dbl;
  logic    [ENTRIES-1:0]                  sweep_en;

  logic    [ENTRIES-1:0]                  scat_rd_hit;
  logic    [ENTRIES-1:0]                  scat_wr_hit;
  logic    [ENTRIES-1:0]                  win_hit;
  logic    [ENTRIES-1:0]                  diag_hit;
  logic    [ENTRIES-1:0]                  owner_busy;

  // ==========================================================================
  // Entry roles
  // ==========================================================================
  logic    [ENTRIES-1:0]                  uncorr;
  logic    [ENTRIES-1:0]                  retained;
  logic    [ENTRIES-1:0]                  free_mask;
  logic    [ENTRIES-1:0]                  free_rest;
  logic    [ENTRY_W-1:0]                  pick_first;
  logic    [ENTRY_W-1:0]                  pick_second;
  logic                                   pick_first_ok;
  logic                                   pick_second_ok;
  logic    [ENTRY_W-1:0]                  done_entry;
  logic    [ENTRY_W-1:0]                  drop_entry;
  logic    [BLOCK_W-1:0]                  block_age;
  logic    [ENTRIES-1:0]                  same_window_nxt;
  logic    [ENTRIES-1:0]                  next_window_nxt;
  logic    [ENTRIES-1:0]                  in_window;

  window_t                                window_nxt;
  window_t                                window_r;

  // Window test of the block start
  // Taken a cycle early from the registered block numbers, for the block
  // number of that cycle and for the one after it, to keep the age subtract
  // off the block-start path. A block start then takes the first if its
  // block number has not changed and the second if it has. An entry's block
  // changes only at a block start, and a restart frees every entry anyway.
  // The test is triplicated, because an upset would free a block of the
  // window or keep an old one.
  always_comb begin
    block_age = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      block_age = i_ctx.block_num - entry_r[e].block;
      same_window_nxt[e] = block_age != '0 && int'(block_age) <= WINDOW_BLOCKS;
      next_window_nxt[e] = int'(block_age) < WINDOW_BLOCKS;
    end
  end

  assign window_nxt = '{
          block_prev: i_ctx.block_num,
          same_window: same_window_nxt,
          next_window: next_window_nxt
      };

  ino_tmr_reg #(
      .WIDTH      ($bits(window_t)),
      .RESET_VALUE('0)
  ) u_window_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (window_nxt),
      .o_q    (window_r)
  );

  assign in_window = (i_ctx.block_num == window_r.block_prev) ? window_r.same_window
                                                              : window_r.next_window;

  always_comb begin
    entry_nxt      = entry_r;
    pair_nxt       = pair_r;
    epoch_nxt      = epoch_r;
    retained       = '0;
    free_mask      = '0;
    free_rest      = '0;
    pick_first     = '0;
    pick_second    = '0;
    pick_first_ok  = 1'b0;
    pick_second_ok = 1'b0;
    done_entry     = i_block_sel ? pair_r.second : pair_r.first;
    drop_entry     = i_block_sel ? pair_r.first : pair_r.second;

    // uncorrectable words
    for (int e = 0; e < ENTRIES; e++) begin
      uncorr[e] = (ram_rvalid[e] && ram_rerr[e]) || ram_sweep_dbl[e];
      if (uncorr[e] && entry_r[e].state == ENTRY_COMPLETE) begin
        entry_nxt[e].state = ENTRY_DEAD;
      end
      if (uncorr[e] && pair_r.valid
          && (ENTRY_W'(e) == pair_r.first || ENTRY_W'(e) == pair_r.second)) begin
        pair_nxt.dead = 1'b1;
      end
    end

    // block end
    if (i_block_done && pair_r.valid) begin
      entry_nxt[drop_entry].state = ENTRY_FREE;
      if (pair_nxt.dead) begin
        entry_nxt[done_entry].state = ENTRY_FREE;
      end else begin
        entry_nxt[done_entry].state = ENTRY_COMPLETE;
        entry_nxt[done_entry].count = i_block_count;
      end
      pair_nxt.valid = 1'b0;
    end

    // restart
    if (i_sched.line_start && i_ctx.line.restart) begin
      for (int e = 0; e < ENTRIES; e++) begin
        entry_nxt[e].state = ENTRY_FREE;
      end
      epoch_nxt      = epoch_r + 1'b1;
      pair_nxt.valid = 1'b0;
    end

    // block start: keep the window's blocks, take the two lowest free entries
    if (i_sched.line_start && i_ctx.block_first) begin
      for (int e = 0; e < ENTRIES; e++) begin
        retained[e] = (entry_nxt[e].state == ENTRY_COMPLETE || entry_nxt[e].state == ENTRY_DEAD)
                      && in_window[e];
        free_mask[e] = !retained[e];
        if (!retained[e]) begin
          entry_nxt[e].state = ENTRY_FREE;
        end
      end
      for (int e = ENTRIES - 1; e >= 0; e--) begin
        if (free_mask[e]) begin
          pick_first    = ENTRY_W'(e);
          pick_first_ok = 1'b1;
        end
      end
      free_rest = free_mask & ~(ENTRIES'(1) << pick_first);
      for (int e = ENTRIES - 1; e >= 0; e--) begin
        if (free_rest[e]) begin
          pick_second    = ENTRY_W'(e);
          pick_second_ok = 1'b1;
        end
      end
      entry_nxt[pick_first].state = ENTRY_ACCUM;
      entry_nxt[pick_first].block = i_ctx.block_num;
      entry_nxt[pick_first].epoch = epoch_nxt;
      entry_nxt[pick_first].count = '0;
      entry_nxt[pick_second].state = ENTRY_ACCUM;
      entry_nxt[pick_second].block = i_ctx.block_num;
      entry_nxt[pick_second].epoch = epoch_nxt;
      entry_nxt[pick_second].count = '0;
      pair_nxt.valid = pick_first_ok && pick_second_ok;
      pair_nxt.dead = 1'b0;
      pair_nxt.first = pick_first;
      pair_nxt.second = pick_second;
    end
  end

  // ==========================================================================
  // Read views
  // ==========================================================================
  // Indexed reads go through these copies, zero-filled up to the full range
  // of their index, so that no read can pass the end of an array. The view
  // of the diagnostic data follows its register.
  localparam int ENTRY_CODES = 1 << ENTRY_W;
  localparam int HOST_CODES = 16;
  localparam int DIAG_CODES = 8;

  logic   [ENTRY_CODES-1:0][RING_WORD_W-1:0] rdata_view;
  logic   [ENTRY_CODES-1:0]                  rerr_view;
  entry_t [ HOST_CODES-1:0]                  entry_view;

  assign rdata_view = (ENTRY_CODES * RING_WORD_W)'(ram_rdata);
  assign rerr_view  = ENTRY_CODES'(ram_rerr);
  assign entry_view = (HOST_CODES * $bits(entry_t))'(entry_r);

  // ==========================================================================
  // Scatter access
  // ==========================================================================
  logic [    ENTRY_W-1:0]              scat_rd_entry;
  logic [EDAC_RD_LAT-1:0][ENTRY_W-1:0] scat_rd_entry_d;

  logic [    ENTRIES-1:0]              first_hot_nxt;
  logic [    ENTRIES-1:0]              second_hot_nxt;
  logic [    ENTRIES-1:0]              first_hot_r;
  logic [    ENTRIES-1:0]              second_hot_r;

  // Pair decoded from its next state, so the RAM requests leave flops
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      first_hot_nxt[e]  = pair_nxt.valid && pair_nxt.first == ENTRY_W'(e);
      second_hot_nxt[e] = pair_nxt.valid && pair_nxt.second == ENTRY_W'(e);
    end
  end

  ino_tmr_reg #(
      .WIDTH      (2 * ENTRIES),
      .RESET_VALUE('0)
  ) u_pair_hot_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    ({second_hot_nxt, first_hot_nxt}),
      .o_q    ({second_hot_r, first_hot_r})
  );

  always_comb begin
    scat_rd_entry = i_scat_rd_sel ? pair_r.second : pair_r.first;
    for (int e = 0; e < ENTRIES; e++) begin
      scat_rd_hit[e] = i_scat_rd && (i_scat_rd_sel ? second_hot_r[e] : first_hot_r[e]);
      scat_wr_hit[e] = i_scat_wr && (i_scat_wr_sel ? second_hot_r[e] : first_hot_r[e]);
    end
  end

  // The read entry is triplicated, because the scatter writes its sum of the
  // word read back into the partner entry.
  ino_tmr_reg #(
      .WIDTH      (EDAC_RD_LAT * ENTRY_W),
      .RESET_VALUE('0)
  ) u_scat_rd_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    ({scat_rd_entry_d[EDAC_RD_LAT-2:0], scat_rd_entry}),
      .o_q    (scat_rd_entry_d)
  );

  assign o_scat_rdata = rdata_view[scat_rd_entry_d[EDAC_RD_LAT-1]];

  // ==========================================================================
  // Window snapshot
  // ==========================================================================
  snap_t               snap_load;
  snap_t               snap_r;
  logic  [ENTRIES-1:0] snap_nxt;
  logic  [ENTRIES-1:0] live;

  // Taken from the registered table to keep the block-start logic off this
  // path. A run starts only at a block start without a restart, where the
  // table's next state differs only in entries that the age test or the
  // live test leaves out anyway. The age test is the early window test's.
  // The live set is held through a run and triplicated.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      snap_nxt[e] = entry_r[e].state == ENTRY_COMPLETE && entry_r[e].epoch == epoch_r
                    && same_window_nxt[e];
    end
  end

  assign snap_load = '{live: snap_nxt, block: i_ctx.block_num};

  ino_tmr_reg #(
      .WIDTH      ($bits(snap_t)),
      .RESET_VALUE('0)
  ) u_snap_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_win_start),
      .i_d    (snap_load),
      .o_q    (snap_r)
  );

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      live[e]    = snap_r.live[e] && entry_r[e].state == ENTRY_COMPLETE;
      win_hit[e] = i_win_rd && live[e];
    end
  end

  // ==========================================================================
  // Window live set summary
  // ==========================================================================
  // The count is summed over two cycles, pairs of entries first, and the
  // mask and block count are delayed to match, so that all three always
  // describe one live set.
  localparam int COUNT_PAIRS = (ENTRIES + 1) / 2;
  localparam int PAIR_W = COUNT_W + 1;
  localparam int COUNT_SUM_W = COUNT_W + $clog2(ENTRIES);
  localparam int COUNT_LEAVES = 8;

  logic [          ENTRIES-1:0][    COUNT_W-1:0] live_count;
  logic [      COUNT_PAIRS-1:0][     PAIR_W-1:0] pair_count_r;
  logic [     COUNT_LEAVES-1:0][COUNT_SUM_W-1:0] count_leaf;
  logic [                  3:0][COUNT_SUM_W-1:0] count_four;
  logic [                  1:0][COUNT_SUM_W-1:0] count_two;
  logic [      COUNT_SUM_W-1:0]                  count_sum;
  logic [          BLOCK_W-1:0]                  live_age;
  logic [MAX_WINDOW_BLOCKS-1:0]                  mask_sum;
  logic [                  3:0]                  blocks_sum;
  logic [MAX_WINDOW_BLOCKS-1:0]                  mask_sum_r;
  logic [                  3:0]                  blocks_sum_r;

  always_comb begin
    mask_sum   = '0;
    blocks_sum = '0;
    live_age   = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      live_count[e] = live[e] ? entry_r[e].count : '0;
      live_age = snap_r.block - entry_r[e].block;
      if (live[e]) begin
        blocks_sum = blocks_sum + 1'b1;
        mask_sum[WINDOW_BLOCKS-int'(live_age)] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_count_r <= '0;
      mask_sum_r   <= '0;
      blocks_sum_r <= '0;
    end else begin
      for (int p = 0; p < COUNT_PAIRS; p++) begin
        if (2 * p + 1 < ENTRIES) begin
          pair_count_r[p] <= PAIR_W'(live_count[2*p]) + PAIR_W'(live_count[2*p+1]);
        end else begin
          pair_count_r[p] <= PAIR_W'(live_count[2*p]);
        end
      end
      mask_sum_r   <= mask_sum;
      blocks_sum_r <= blocks_sum;
    end
  end

  // Three adder levels at most, for up to eight pairs
  always_comb begin
    count_leaf = '0;
    for (int p = 0; p < COUNT_PAIRS; p++) begin
      count_leaf[p] = COUNT_SUM_W'(pair_count_r[p]);
    end
    for (int k = 0; k < 4; k++) begin
      count_four[k] = count_leaf[2*k] + count_leaf[2*k+1];
    end
    for (int k = 0; k < 2; k++) begin
      count_two[k] = count_four[2*k] + count_four[2*k+1];
    end
    count_sum = count_two[0] + count_two[1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_win_count  <= '0;
      o_win_mask   <= '0;
      o_win_blocks <= '0;
    end else begin
      o_win_count  <= 32'(count_sum);
      o_win_mask   <= mask_sum_r;
      o_win_blocks <= blocks_sum_r;
    end
  end

  // ==========================================================================
  // Window sum
  // ==========================================================================
  // Each value is summed in a low and a high half, so that no carry runs
  // over more than half a value in one cycle. The low halves are paired at
  // the leaves and their tree runs a stage ahead. Each low sum passes its
  // carry, registered, to the high sum of the same leaves a stage later.
  localparam int WIN_LO_W = WIN_W / 2;
  localparam int WIN_HI_W = WIN_W - WIN_LO_W;

  logic [  EDAC_RD_LAT-1:0][ ENTRIES-1:0] win_en_d;
  logic [   WIN_RD_LAT-1:0]               win_valid_d;
  logic [WIN_TREE_STAGES:0]               win_err_d;
  logic [   STAT_LANES-1:0][WIN_LO_W-1:0] win_leaf_lo  [     WIN_LEAVES];
  logic [   STAT_LANES-1:0][WIN_LO_W-1:0] win_lo       [WIN_TREE_STAGES] [WIN_LEAVES/2];
  logic [   STAT_LANES-1:0]               win_carry    [WIN_TREE_STAGES] [WIN_LEAVES/2];
  logic [   STAT_LANES-1:0][WIN_HI_W-1:0] win_hi       [WIN_TREE_STAGES] [  WIN_LEAVES];
  logic [   STAT_LANES-1:0][WIN_LO_W-1:0] win_lo_out_r;
  logic [   STAT_LANES-1:0][WIN_HI_W-1:0] win_hi_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_en_d    <= '0;
      win_valid_d <= '0;
      win_err_d   <= '0;
    end else begin
      win_en_d <= {win_en_d[EDAC_RD_LAT-2:0], win_hit};
      win_valid_d <= {win_valid_d[WIN_RD_LAT-2:0], i_win_rd};
      win_err_d <= {
        win_err_d[WIN_TREE_STAGES-1:0], |(win_en_d[EDAC_RD_LAT-1] & ram_rerr & ram_rvalid)
      };
    end
  end

  // Leaves
  // Low halves are summed ungated and the enables pick the sum, one half or
  // zero behind the adder, to keep their wide fan-out off the carry path.
  logic [WIN_LEAVES-1:0] win_leaf_en;

  for (genvar k = 0; k < WIN_LEAVES; k++) begin : g_win_leaf
    if (k < ENTRIES) begin : g_used
      assign win_leaf_en[k] = win_en_d[EDAC_RD_LAT-1][k];

      always_comb begin
        for (int n = 0; n < STAT_LANES; n++) begin
          win_leaf_lo[k][n] = ram_rdata[k][STAT_W*n+:WIN_LO_W];
        end
      end

      always_ff @(posedge i_clk) begin
        for (int n = 0; n < STAT_LANES; n++) begin
          win_hi[0][k][n] <= win_en_d[EDAC_RD_LAT-1][k]
                             ? WIN_HI_W'(ram_rdata[k][STAT_W*n+WIN_LO_W+:STAT_W-WIN_LO_W]) : '0;
        end
      end
    end else begin : g_pad
      assign win_leaf_en[k] = 1'b0;
      assign win_leaf_lo[k] = '0;
      assign win_hi[0][k]   = '0;
    end
  end

  // Low halves, paired at the leaves
  for (genvar k = 0; k < WIN_LEAVES / 2; k++) begin : g_win_lo_leaf
    logic [1:0] pair_en;

    assign pair_en = {win_leaf_en[2*k+1], win_leaf_en[2*k]};

    always_ff @(posedge i_clk) begin
      for (int n = 0; n < STAT_LANES; n++) begin
        case (pair_en)
          2'b11: begin
            {win_carry[0][k][n], win_lo[0][k][n]} <= (WIN_LO_W + 1)'(win_leaf_lo[2*k][n])
                                                     + (WIN_LO_W + 1)'(win_leaf_lo[2*k+1][n]);
          end
          2'b01: begin
            {win_carry[0][k][n], win_lo[0][k][n]} <= (WIN_LO_W + 1)'(win_leaf_lo[2*k][n]);
          end
          2'b10: begin
            {win_carry[0][k][n], win_lo[0][k][n]} <= (WIN_LO_W + 1)'(win_leaf_lo[2*k+1][n]);
          end
          default: begin
            {win_carry[0][k][n], win_lo[0][k][n]} <= '0;
          end
        endcase
      end
    end
  end

  for (genvar s = 1; s < WIN_TREE_STAGES; s++) begin : g_win_lo
    for (genvar k = 0; k < (WIN_LEAVES >> (s + 1)); k++) begin : g_node
      always_ff @(posedge i_clk) begin
        for (int n = 0; n < STAT_LANES; n++) begin
          {win_carry[s][k][n], win_lo[s][k][n]} <= (WIN_LO_W + 1)'(win_lo[s-1][2*k][n])
                                                   + (WIN_LO_W + 1)'(win_lo[s-1][2*k+1][n]);
        end
      end
    end
  end

  // High halves, each with the carry of the same leaves' low sum
  for (genvar s = 1; s < WIN_TREE_STAGES; s++) begin : g_win_hi
    for (genvar k = 0; k < (WIN_LEAVES >> s); k++) begin : g_node
      always_ff @(posedge i_clk) begin
        for (int n = 0; n < STAT_LANES; n++) begin
          win_hi[s][k][n] <= win_hi[s-1][2*k][n] + win_hi[s-1][2*k+1][n]
                             + WIN_HI_W'(win_carry[s-1][k][n]);
        end
      end
    end
  end

  // Last stage
  always_ff @(posedge i_clk) begin
    for (int n = 0; n < STAT_LANES; n++) begin
      win_lo_out_r[n] <= win_lo[WIN_TREE_STAGES-1][0][n];
      win_hi_out_r[n] <= win_hi[WIN_TREE_STAGES-1][0][n] + win_hi[WIN_TREE_STAGES-1][1][n]
                         + WIN_HI_W'(win_carry[WIN_TREE_STAGES-1][0][n]);
    end
  end

  always_comb begin
    for (int n = 0; n < STAT_LANES; n++) begin
      o_win_data[n] = {win_hi_out_r[n], win_lo_out_r[n]};
    end
  end

  assign o_win_valid = win_valid_d[WIN_RD_LAT-1];
  assign o_win_err   = win_err_d[WIN_TREE_STAGES];

  // ==========================================================================
  // Diagnostic read
  // ==========================================================================
  logic [    ENTRY_W-1:0] diag_entry_r;
  logic [    RING_AW-1:0] diag_word_r;
  logic                   diag_busy_r;
  logic                   diag_done_r;
  logic                   diag_err_r;
  logic [EDAC_RD_LAT-1:0] diag_pipe_r;
  logic [RING_WORD_W-1:0] diag_data_r;
  logic                   diag_issue;
  logic                   diag_sel_ok;
  logic [            3:0] host_entry;
  logic [            9:0] host_word;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      owner_busy[e] = scat_rd_hit[e] || scat_wr_hit[e] || win_hit[e];
      diag_hit[e]   = diag_busy_r && diag_entry_r == ENTRY_W'(e) && !owner_busy[e];
    end
    diag_issue  = |diag_hit;
    host_entry  = i_host_req.wdata[3:0];
    host_word   = i_host_req.wdata[25:16];
    diag_sel_ok = int'(host_entry) < ENTRIES && int'(host_word) < RING_WORDS;
  end

  logic host_diag_write;
  assign host_diag_write = i_host_req.req && i_host_req.we && i_host_req.addr == ADDR_DIAG_SEL;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      diag_entry_r <= '0;
      diag_word_r  <= '0;
      diag_busy_r  <= 1'b0;
      diag_done_r  <= 1'b0;
      diag_err_r   <= 1'b0;
      diag_pipe_r  <= '0;
    end else begin
      diag_pipe_r <= {diag_pipe_r[EDAC_RD_LAT-2:0], diag_issue};
      if (diag_issue) begin
        diag_busy_r <= 1'b0;
      end
      if (diag_pipe_r[EDAC_RD_LAT-1]) begin
        diag_done_r <= 1'b1;
        diag_err_r  <= rerr_view[diag_entry_r];
      end
      if (host_diag_write && diag_sel_ok) begin
        diag_entry_r <= ENTRY_W'(host_entry);
        diag_word_r  <= RING_AW'(host_word);
        diag_busy_r  <= 1'b1;
        diag_done_r  <= 1'b0;
        diag_err_r   <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (diag_pipe_r[EDAC_RD_LAT-1]) begin
      diag_data_r <= rdata_view[diag_entry_r];
    end
  end

  logic [DIAG_CODES-1:0][AXIL_DATA_W-1:0] diag_view;

  assign diag_view = (DIAG_CODES * AXIL_DATA_W)'(diag_data_r);

  // ==========================================================================
  // Host window
  // ==========================================================================
  logic      [15:0] host_addr;
  logic      [ 3:0] host_index;
  logic      [ 2:0] host_piece;
  host_rsp_t        host_rsp_nxt;

  always_comb begin
    host_addr    = i_host_req.addr;
    host_index   = host_addr[5:2];
    host_piece   = host_addr[4:2] - 3'd2;
    host_rsp_nxt = '0;
    host_rsp_nxt.ack = i_host_req.req;
    if (i_host_req.req) begin
      if (i_host_req.we) begin
        host_rsp_nxt.err = !(host_addr == ADDR_DIAG_SEL && diag_sel_ok);
      end else if (host_addr[1:0] != 2'b00) begin
        host_rsp_nxt.err = 1'b1;
      end else if (host_addr[15:6] == ADDR_TABLE[15:6]) begin
        if (int'(host_index) < ENTRIES) begin
          host_rsp_nxt.rdata[31:30] = entry_view[host_index].state;
          host_rsp_nxt.rdata[29:26] = entry_view[host_index].epoch;
          host_rsp_nxt.rdata[15:0]  = entry_view[host_index].block;
        end else begin
          host_rsp_nxt.err = 1'b1;
        end
      end else if (host_addr[15:6] == ADDR_COUNT[15:6]) begin
        if (int'(host_index) < ENTRIES) begin
          host_rsp_nxt.rdata = 32'(entry_view[host_index].count);
        end else begin
          host_rsp_nxt.err = 1'b1;
        end
      end else if (host_addr == ADDR_DIAG_SEL) begin
        host_rsp_nxt.rdata[3:0]   = 4'(diag_entry_r);
        host_rsp_nxt.rdata[25:16] = 10'(diag_word_r);
      end else if (host_addr == ADDR_DIAG_STATUS) begin
        host_rsp_nxt.rdata[0] = diag_done_r;
        host_rsp_nxt.rdata[1] = diag_err_r;
      end else if (host_addr >= ADDR_DIAG_DATA
                   && host_addr < ADDR_DIAG_DATA + 16'(4 * DIAG_PIECES)) begin
        host_rsp_nxt.rdata = diag_view[host_piece];
      end else begin
        host_rsp_nxt.err = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_host_rsp <= '0;
    end else begin
      o_host_rsp <= host_rsp_nxt;
    end
  end

  // ==========================================================================
  // Entry RAMs
  // ==========================================================================
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    always_comb begin
      ram_req[e]  = scat_rd_hit[e] || scat_wr_hit[e] || win_hit[e] || diag_hit[e];
      ram_we[e]   = scat_wr_hit[e];
      sweep_en[e] = entry_r[e].state == ENTRY_COMPLETE;
      if (scat_wr_hit[e]) begin
        ram_addr[e] = i_scat_wr_addr;
      end else if (scat_rd_hit[e]) begin
        ram_addr[e] = i_scat_rd_addr;
      end else if (win_hit[e]) begin
        ram_addr[e] = i_win_addr;
      end else begin
        ram_addr[e] = diag_word_r;
      end
    end

    ino_edac_ram #(
        .WORDS     (RING_WORDS),
        .DATA_W    (RING_WORD_W),
        .MEM       (MEM_RING),
        .INST      (e),
        .WRITE_BACK(1),
        .SWEEP     (1)
    ) u_entry_ram (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (ram_req[e]),
        .i_we       (ram_we[e]),
        .i_addr     (ram_addr[e]),
        .i_wdata    (i_scat_wr_data),
        .i_free     (!ram_req[e]),
        .i_sweep_en (sweep_en[e]),
        .o_rvalid   (ram_rvalid[e]),
        .o_rdata    (ram_rdata[e]),
        .o_rerr     (ram_rerr[e]),
        .o_evt      (o_evt[e]),
        .o_sweep_dbl(ram_sweep_dbl[e])
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (WINDOW_BLOCKS > MAX_WINDOW_BLOCKS) begin : g_window_too_large
    $error("WINDOW_BLOCKS %0d exceeds %0d", WINDOW_BLOCKS, MAX_WINDOW_BLOCKS);
  end

  if (COUNT_PAIRS > COUNT_LEAVES) begin : g_count_tree_small
    $error("window count tree has %0d leaves for %0d pairs", COUNT_LEAVES, COUNT_PAIRS);
  end

`ifndef SYNTHESIS
  for (genvar e = 0; e < ENTRIES; e++) begin : g_check
    a_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {scat_rd_hit[e], scat_wr_hit[e], win_hit[e], diag_hit[e]}
    ));

    a_scatter_on_pair :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (scat_rd_hit[e] || scat_wr_hit[e]) |-> entry_r[e].state == ENTRY_ACCUM);

    a_window_on_complete :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      win_hit[e] |-> entry_r[e].state == ENTRY_COMPLETE);
  end

  a_pair_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_sched.line_start && i_ctx.block_first) |-> (pick_first_ok && pick_second_ok));

  for (genvar e = 0; e < ENTRIES; e++) begin : g_check_hot
    a_pair_hot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      first_hot_r[e] == (pair_r.valid && pair_r.first == ENTRY_W'(e))
      && second_hot_r[e] == (pair_r.valid && pair_r.second == ENTRY_W'(e)));
  end

  a_scatter_read_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scat_rd_entry_d[EDAC_RD_LAT-1] == $past(
      scat_rd_entry, EDAC_RD_LAT
  ))
  else $error("scatter read data taken from another entry");

  a_pair_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pair_r.valid |-> pair_r.first != pair_r.second);

  // The early window test agrees with the age at the block start for every
  // entry that can be retained
  logic [ENTRIES-1:0] window_check;
  logic [BLOCK_W-1:0] window_age;

  always_comb begin
    window_age = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      window_age = i_ctx.block_num - entry_r[e].block;
      window_check[e] = (entry_nxt[e].state != ENTRY_COMPLETE && entry_nxt[e].state != ENTRY_DEAD)
                        || (in_window[e] == (window_age != '0
                                               && int'(window_age) <= WINDOW_BLOCKS));
    end
  end

  a_window_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_sched.line_start && i_ctx.block_first) |-> &window_check)
  else $error("early window test differs from the block age");

  a_window_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_win_blocks) <= WINDOW_BLOCKS);

  // The snapshot from the registered table equals the one from its next
  // state, as it does at every block start without a restart
  logic [ENTRIES-1:0] snap_check;
  logic [BLOCK_W-1:0] check_age;

  always_comb begin
    check_age = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      check_age = i_ctx.block_num - entry_nxt[e].block;
      snap_check[e] = entry_nxt[e].state == ENTRY_COMPLETE && entry_nxt[e].epoch == epoch_nxt
                      && check_age != '0 && int'(check_age) <= WINDOW_BLOCKS;
    end
  end

  a_snapshot_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_win_start && !(|uncorr) |-> snap_nxt == snap_check);
`endif

endmodule
