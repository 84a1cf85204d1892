// ============================================================================
// ino_stat_ring_table.sv : ring entry table, access steering and window snapshot
// ============================================================================

module ino_stat_ring_table
  import ino_pkg::*;
#(
    parameter  int WINDOW_BLOCKS = 8,
    localparam int ENTRIES       = WINDOW_BLOCKS + 2,
    localparam int ENTRY_W       = $clog2(ENTRIES)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  sched_t                         i_sched,
    input  seq_ctx_t                       i_ctx,
    // block end from the scatter
    input  logic                           i_block_done,
    input  logic                           i_block_sel,
    input  logic        [RING_COUNT_W-1:0] i_block_count,
    // uncorrectable words of the entry RAMs
    input  logic        [     ENTRIES-1:0] i_ram_rvalid,
    input  logic        [     ENTRIES-1:0] i_ram_rerr,
    input  logic        [     ENTRIES-1:0] i_ram_sweep_dbl,
    // scatter steering
    input  logic                           i_scat_rd,
    input  logic                           i_scat_rd_sel,
    input  logic                           i_scat_wr,
    input  logic                           i_scat_wr_sel,
    output logic        [     ENTRIES-1:0] o_scat_rd_hit,
    output logic        [     ENTRIES-1:0] o_scat_wr_hit,
    output logic        [     ENTRY_W-1:0] o_scat_rd_entry,
    // window steering
    input  logic                           i_win_start,
    input  logic                           i_win_rd,
    output logic        [     ENTRIES-1:0] o_win_hit,
    output logic        [     ENTRIES-1:0] o_live,
    output logic        [     BLOCK_W-1:0] o_snap_block,
    // table
    output ring_entry_t [     ENTRIES-1:0] o_entry
);

  // ==========================================================================
  // Types
  // ==========================================================================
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
  ring_entry_t [ENTRIES-1:0] entry_r;
  ring_entry_t [ENTRIES-1:0] entry_nxt;
  pair_t                     pair_r;
  pair_t                     pair_nxt;
  logic        [EPOCH_W-1:0] epoch_r;
  logic        [EPOCH_W-1:0] epoch_nxt;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_table
    ino_tmr_reg #(
        .WIDTH      ($bits(ring_entry_t)),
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

  assign o_entry = entry_r;

  // ==========================================================================
  // Entry roles
  // ==========================================================================
  logic    [ENTRIES-1:0] uncorr;
  logic    [ENTRIES-1:0] retained;
  logic    [ENTRIES-1:0] free_mask;
  logic    [ENTRIES-1:0] free_rest;
  logic    [ENTRY_W-1:0] pick_first;
  logic    [ENTRY_W-1:0] pick_second;
  logic                  pick_first_ok;
  logic                  pick_second_ok;
  logic    [ENTRY_W-1:0] done_entry;
  logic    [ENTRY_W-1:0] drop_entry;
  logic    [BLOCK_W-1:0] block_age;
  logic    [ENTRIES-1:0] same_window_nxt;
  logic    [ENTRIES-1:0] next_window_nxt;
  logic    [ENTRIES-1:0] in_window;

  window_t               window_nxt;
  window_t               window_r;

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
      uncorr[e] = (i_ram_rvalid[e] && i_ram_rerr[e]) || i_ram_sweep_dbl[e];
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
      o_scat_rd_hit[e] = i_scat_rd && (i_scat_rd_sel ? second_hot_r[e] : first_hot_r[e]);
      o_scat_wr_hit[e] = i_scat_wr && (i_scat_wr_sel ? second_hot_r[e] : first_hot_r[e]);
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

  assign o_scat_rd_entry = scat_rd_entry_d[EDAC_RD_LAT-1];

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
      live[e]      = snap_r.live[e] && entry_r[e].state == ENTRY_COMPLETE;
      o_win_hit[e] = i_win_rd && live[e];
    end
  end

  assign o_live       = live;
  assign o_snap_block = snap_r.block;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  for (genvar e = 0; e < ENTRIES; e++) begin : g_check
    a_scatter_on_pair :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_scat_rd_hit[e] || o_scat_wr_hit[e]) |-> entry_r[e].state == ENTRY_ACCUM);

    a_window_on_complete :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_win_hit[e] |-> entry_r[e].state == ENTRY_COMPLETE);

    a_pair_hot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      first_hot_r[e] == (pair_r.valid && pair_r.first == ENTRY_W'(e))
      && second_hot_r[e] == (pair_r.valid && pair_r.second == ENTRY_W'(e)));
  end

  a_pair_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_sched.line_start && i_ctx.block_first) |-> (pick_first_ok && pick_second_ok));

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
