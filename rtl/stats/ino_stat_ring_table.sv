// ============================================================================
// ino_stat_ring_table.sv : ring entry table, access steering and window snapshot
// ============================================================================

module ino_stat_ring_table
  import ino_pkg::*;
#(
    parameter  int WINDOW_BLOCKS = 8,
    parameter  int SEGMENTS      = 4,
    localparam int ENTRIES       = WINDOW_BLOCKS + 2,
    localparam int ENTRY_W       = $clog2(ENTRIES)
) (
    input  logic                                                               i_clk,
    input  logic                                                               i_rst_n,
    input  sched_t                                                             i_sched,
    input  seq_ctx_t                                                           i_ctx,
    input  seg_sched_t                                                         i_seg,
    // block end from the scatter
    input  logic                                                               i_block_done,
    input  logic                                                               i_block_sel,
    input  logic        [MAX_SEGMENTS-1:0][RING_COUNT_W-1:0]                   i_block_count,
    // uncorrectable words of the entry RAMs, by region
    input  logic        [     ENTRIES-1:0][    SEGMENTS-1:0]                   i_bad,
    input  logic        [     ENTRIES-1:0][    SEGMENTS-1:0]                   i_sweep_bad,
    // scatter steering
    input  logic                                                               i_scat_rd,
    input  logic                                                               i_scat_rd_sel,
    input  logic                                                               i_scat_wr,
    input  logic                                                               i_scat_wr_sel,
    output logic        [     ENTRIES-1:0]                                     o_scat_rd_hit,
    output logic        [     ENTRIES-1:0]                                     o_scat_wr_hit,
    output logic        [     ENTRY_W-1:0]                                     o_scat_rd_entry,
    // window steering
    input  logic                                                               i_win_start,
    input  logic        [   SEGMENT_W-1:0]                                     i_win_seg,
    input  logic                                                               i_win_rd,
    output logic        [     ENTRIES-1:0]                                     o_win_hit,
    output logic        [     ENTRIES-1:0]                                     o_live,
    output logic        [     BLOCK_W-1:0]                                     o_snap_block,
    output logic        [   SEGMENT_W-1:0]                                     o_snap_seg,
    output logic        [     ENTRIES-1:0][RING_COUNT_W-1:0]                   o_live_count,
    // table
    output ring_entry_t [     ENTRIES-1:0]                                     o_entry,
    output logic        [     ENTRIES-1:0][    SEGMENTS-1:0][RING_COUNT_W-1:0] o_count,
    output logic        [     ENTRIES-1:0][    SEGMENTS-1:0]                   o_dead,
    output logic                                                               o_segmented,
    output logic        [MAX_SEGMENTS-1:0][             3:0]                   o_seg_live
);

  // ==========================================================================
  // Types
  // ==========================================================================
  typedef struct packed {
    logic               valid;
    logic [ENTRY_W-1:0] first;
    logic [ENTRY_W-1:0] second;
  } pair_t;

  typedef struct packed {
    logic [BLOCK_W-1:0] block_prev;
    logic [ENTRIES-1:0] same_window;
    logic [ENTRIES-1:0] next_window;
  } window_t;

  typedef struct packed {
    logic [ENTRIES-1:0]   live;
    logic [BLOCK_W-1:0]   block;
    logic [SEGMENT_W-1:0] seg;
  } snap_t;

  typedef struct packed {
    logic [ENTRIES-1:0]  fresh;
    logic [SEGMENTS-1:0] dead;
  } alloc_t;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int EXTRA_SEGMENTS = (SEGMENTS > 1) ? SEGMENTS - 1 : 1;
  localparam logic [SEGMENTS-1:0] ALL_REGIONS = '1;
  localparam logic [SEGMENTS-1:0] FIRST_REGION = SEGMENTS'(1);

  // ==========================================================================
  // Entry table, pair and epoch (TMR)
  // ==========================================================================
  ring_entry_t [ ENTRIES-1:0]                                 entry_r;
  ring_entry_t [ ENTRIES-1:0]                                 entry_nxt;
  pair_t                                                      pair_r;
  pair_t                                                      pair_nxt;
  logic        [ EPOCH_W-1:0]                                 epoch_r;
  logic        [ EPOCH_W-1:0]                                 epoch_nxt;

  logic        [ ENTRIES-1:0][SEGMENTS-1:0][RING_COUNT_W-1:0] count_r;
  logic        [ ENTRIES-1:0][SEGMENTS-1:0][RING_COUNT_W-1:0] count_nxt;
  logic        [ ENTRIES-1:0][SEGMENTS-1:0]                   dead_r;
  logic        [ ENTRIES-1:0][SEGMENTS-1:0]                   dead_nxt;
  logic        [ ENTRIES-1:0][SEGMENTS-1:0][RING_COUNT_W-1:0] count_now;
  logic        [ ENTRIES-1:0][SEGMENTS-1:0]                   dead_now;
  alloc_t                                                     alloc_nxt;
  alloc_t                                                     alloc_r;
  logic        [ ENTRIES-1:0]                                 first_hot_nxt;
  logic        [ ENTRIES-1:0]                                 second_hot_nxt;
  logic                                                       segmented_r;
  logic        [SEGMENTS-1:0]                                 active;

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

  // Segment 0 keeps its count in the entry word, the others have their own
  for (genvar e = 0; e < ENTRIES; e++) begin : g_count
    assign count_r[e][0] = entry_r[e].count;

    if (SEGMENTS > 1) begin : g_extra
      logic [EXTRA_SEGMENTS-1:0][RING_COUNT_W-1:0] extra_nxt;
      logic [EXTRA_SEGMENTS-1:0][RING_COUNT_W-1:0] extra_r;

      assign extra_nxt = count_nxt[e][SEGMENTS-1:1];

      ino_tmr_reg #(
          .WIDTH      (EXTRA_SEGMENTS * RING_COUNT_W),
          .RESET_VALUE('0)
      ) u_count_reg (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_en   (1'b1),
          .i_d    (extra_nxt),
          .o_q    (extra_r)
      );

      assign count_r[e][SEGMENTS-1:1] = extra_r;
    end
  end

  ino_tmr_reg #(
      .WIDTH      (ENTRIES * SEGMENTS),
      .RESET_VALUE('0)
  ) u_dead_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (dead_nxt),
      .o_q    (dead_r)
  );

  // Mode of the scheduled line. It changes only at a restart line, which
  // frees every entry in the same cycle.
  ino_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_mode_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_sched.line_start),
      .i_d    (i_seg.segmented),
      .o_q    (segmented_r)
  );

  // New pair
  // The region counts and flags of a new pair are cleared a cycle after its
  // allocation, to keep their fan-out off the entry pick. Every reader takes
  // them through the views below, which show the cleared values at once.
  ino_tmr_reg #(
      .WIDTH      ($bits(alloc_t)),
      .RESET_VALUE('0)
  ) u_alloc_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (alloc_nxt),
      .o_q    (alloc_r)
  );

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      count_now[e] = count_r[e];
      dead_now[e]  = dead_r[e];
      if (alloc_r.fresh[e]) begin
        for (int g = 1; g < SEGMENTS; g++) begin
          count_now[e][g] = '0;
        end
        dead_now[e] = alloc_r.dead;
      end
    end
  end

  assign active      = segmented_r ? ALL_REGIONS : FIRST_REGION;
  assign o_entry     = entry_r;
  assign o_count     = count_now;
  assign o_dead      = dead_now;
  assign o_segmented = segmented_r;

  // ==========================================================================
  // Entry roles
  // ==========================================================================
  logic    [ ENTRIES-1:0]               uncorr;
  logic    [ ENTRIES-1:0][SEGMENTS-1:0] bad;
  logic    [SEGMENTS-1:0]               pair_bad;
  logic    [SEGMENTS-1:0]               pair_dead;
  logic    [SEGMENTS-1:0]               restart_regions;
  logic    [ ENTRIES-1:0]               retained;
  logic    [ ENTRIES-1:0]               first_hot;
  logic    [ ENTRIES-1:0]               second_hot;
  logic    [ ENTRY_W-1:0]               pick_first;
  logic    [ ENTRY_W-1:0]               pick_second;
  logic                                 pick_first_ok;
  logic                                 pick_second_ok;
  logic    [ ENTRY_W-1:0]               done_entry;
  logic    [ ENTRY_W-1:0]               drop_entry;
  logic    [ BLOCK_W-1:0]               block_age;
  logic    [ ENTRIES-1:0]               same_window_nxt;
  logic    [ ENTRIES-1:0]               next_window_nxt;
  logic    [ ENTRIES-1:0]               in_window;
  logic    [ ENTRIES-1:0]               held;
  logic    [ ENTRIES-1:0]               pair_read;
  logic                                 same_block;

  window_t                              window_nxt;
  window_t                              window_r;
  logic    [ ENTRIES-1:0]               first_hot_r;
  logic    [ ENTRIES-1:0]               second_hot_r;

  // Window test of the block start
  // Taken a cycle early from the registered block numbers, for the block
  // number of that cycle and for the one after it, to keep the age subtract
  // off the block-start path. A block start then takes the first if its
  // block number has not changed and the second if it has. An entry's block
  // changes only at a block start, and a restart frees every entry anyway.
  // The test is triplicated, because an upset would free a block of the
  // window or keep an old one.
  //
  // The age is taken apart at AGE_LOW_W bits, so that no subtract runs
  // over the whole block number. An age below 2^AGE_LOW_W has a high part
  // of zero, which means equal high parts of the block numbers, or high
  // parts one apart when the low part borrows. The low part is then the age.
  localparam int AGE_LOW_W = 4;

  logic [AGE_LOW_W:0] age_low;
  logic               age_small;

  always_comb begin
    age_low   = '0;
    age_small = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      age_low = {1'b0, i_ctx.block_num[AGE_LOW_W-1:0]} - {1'b0, entry_r[e].block[AGE_LOW_W-1:0]};
      if (age_low[AGE_LOW_W]) begin
        age_small = i_ctx.block_num[BLOCK_W-1:AGE_LOW_W]
                    == entry_r[e].block[BLOCK_W-1:AGE_LOW_W] + 1'b1;
      end else begin
        age_small = i_ctx.block_num[BLOCK_W-1:AGE_LOW_W] == entry_r[e].block[BLOCK_W-1:AGE_LOW_W];
      end
      block_age          = BLOCK_W'(age_low[AGE_LOW_W-1:0]);
      same_window_nxt[e] = age_small && block_age != '0 && int'(block_age) <= WINDOW_BLOCKS;
      next_window_nxt[e] = age_small && int'(block_age) < WINDOW_BLOCKS;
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

  assign same_block = i_ctx.block_num == window_r.block_prev;
  assign in_window  = same_block ? window_r.same_window : window_r.next_window;

  // Picks for both outcomes of the window test
  // Both are formed from flops, and the block number compare then selects
  // one, to keep the compare off the pick chain. A pick is the lowest set
  // bit of a free mask, kept one-hot up to the entry writes.
  logic [1:0][ENTRIES-1:0] kept_case;
  logic [1:0][ENTRIES-1:0] free_case;
  logic [1:0][ENTRIES-1:0] rest_case;
  logic [1:0][ENTRIES-1:0] first_case;
  logic [1:0][ENTRIES-1:0] second_case;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      held[e] = (entry_r[e].state == ENTRY_COMPLETE || entry_r[e].state == ENTRY_DEAD)
                && !i_ctx.line.restart;
    end
    kept_case[0] = held & window_r.same_window;
    kept_case[1] = held & window_r.next_window;
    for (int c = 0; c < 2; c++) begin
      free_case[c]   = ~kept_case[c];
      first_case[c]  = free_case[c] & (~free_case[c] + 1'b1);
      rest_case[c]   = free_case[c] & ~first_case[c];
      second_case[c] = rest_case[c] & (~rest_case[c] + 1'b1);
    end
  end

  // A segment restart hits every entry, a new pair included
  assign restart_regions = i_sched.line_start ? i_seg.seg_restart[SEGMENTS-1:0] : '0;

  always_comb begin
    entry_nxt      = entry_r;
    count_nxt      = count_now;
    dead_nxt       = dead_now;
    pair_bad       = '0;
    pair_dead      = '0;
    pair_nxt       = pair_r;
    epoch_nxt      = epoch_r;
    retained       = '0;
    first_hot      = '0;
    second_hot     = '0;
    pick_first     = '0;
    pick_second    = '0;
    pick_first_ok  = 1'b0;
    pick_second_ok = 1'b0;
    done_entry     = i_block_sel ? pair_r.second : pair_r.first;
    drop_entry     = i_block_sel ? pair_r.first : pair_r.second;

    // uncorrectable words and segment restarts: a region of the pair dies
    // in both entries
    for (int e = 0; e < ENTRIES; e++) begin
      bad[e]    = i_bad[e] & active;
      uncorr[e] = |{i_bad[e], i_sweep_bad[e]};
      if (entry_r[e].state == ENTRY_COMPLETE) begin
        dead_nxt[e] = dead_nxt[e] | bad[e] | (i_sweep_bad[e] & active);
      end
      if (pair_read[e]) begin
        pair_bad = pair_bad | bad[e];
      end
      if (i_sched.line_start) begin
        dead_nxt[e] = dead_nxt[e] | restart_regions;
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      if (first_hot_r[e] || second_hot_r[e]) begin
        dead_nxt[e] = dead_nxt[e] | pair_bad;
        pair_dead   = pair_dead | dead_nxt[e];
      end
    end

    // an entry dies with its last active region
    for (int e = 0; e < ENTRIES; e++) begin
      if (entry_r[e].state == ENTRY_COMPLETE && (dead_nxt[e] & active) == active) begin
        entry_nxt[e].state = ENTRY_DEAD;
      end
    end

    // block end
    // The counts of segments 1 and up are taken even when the block dies,
    // which keeps the dead test off their load enables.
    if (i_block_done && pair_r.valid) begin
      entry_nxt[drop_entry].state = ENTRY_FREE;
      for (int g = 1; g < SEGMENTS; g++) begin
        count_nxt[done_entry][g] = active[g] ? i_block_count[g] : '0;
      end
      if ((pair_dead & active) == active) begin
        entry_nxt[done_entry].state = ENTRY_FREE;
      end else begin
        entry_nxt[done_entry].state = ENTRY_COMPLETE;
        count_nxt[done_entry][0]    = i_block_count[0];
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
    // The kept set is taken from the registered states. A block never ends
    // in a line start cycle, and a dying entry is kept as it was.
    if (i_sched.line_start && i_ctx.block_first) begin
      retained   = same_block ? kept_case[0] : kept_case[1];
      first_hot  = same_block ? first_case[0] : first_case[1];
      second_hot = same_block ? second_case[0] : second_case[1];
      for (int e = 0; e < ENTRIES; e++) begin
        if (!retained[e]) begin
          entry_nxt[e].state = ENTRY_FREE;
        end
      end
      for (int e = 0; e < ENTRIES; e++) begin
        if (first_hot[e] || second_hot[e]) begin
          entry_nxt[e].state = ENTRY_ACCUM;
          entry_nxt[e].block = i_ctx.block_num;
          entry_nxt[e].epoch = epoch_nxt;
          count_nxt[e][0]    = '0;
        end
        if (first_hot[e]) begin
          pick_first = pick_first | ENTRY_W'(e);
        end
        if (second_hot[e]) begin
          pick_second = pick_second | ENTRY_W'(e);
        end
      end
      pick_first_ok   = |first_hot;
      pick_second_ok  = |second_hot;
      pair_nxt.valid  = pick_first_ok && pick_second_ok;
      pair_nxt.first  = pick_first;
      pair_nxt.second = pick_second;
    end

    for (int e = 0; e < ENTRIES; e++) begin
      entry_nxt[e].count = count_nxt[e][0];
    end
  end

  // ==========================================================================
  // Scatter access
  // ==========================================================================
  logic [    ENTRY_W-1:0]              scat_rd_entry;
  logic [EDAC_RD_LAT-1:0][ENTRY_W-1:0] scat_rd_entry_d;


  // Pair decoded from its next state, so the RAM requests leave flops
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      first_hot_nxt[e]  = pair_nxt.valid && pair_nxt.first == ENTRY_W'(e);
      second_hot_nxt[e] = pair_nxt.valid && pair_nxt.second == ENTRY_W'(e);
    end
    alloc_nxt.fresh = (i_sched.line_start && i_ctx.block_first)
                      ? (first_hot_nxt | second_hot_nxt) : '0;
    alloc_nxt.dead = restart_regions;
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

  // Reads issued in the pair
  // An error kills a region of the pair only when its read was issued while
  // the entry was in the pair. A walker or diagnostic read issued in the
  // last cycles of an entry's old block returns after the block start that
  // reuses it, with a word of the old block that the new block overwrites
  // before it reads it.
  logic [EDAC_RD_LAT-1:0][ENTRIES-1:0] hot_issue_d;

  ino_tmr_reg #(
      .WIDTH      (EDAC_RD_LAT * ENTRIES),
      .RESET_VALUE('0)
  ) u_hot_issue_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    ({hot_issue_d[EDAC_RD_LAT-2:0], first_hot_r | second_hot_r}),
      .o_q    (hot_issue_d)
  );

  assign pair_read = (first_hot_r | second_hot_r) & hot_issue_d[EDAC_RD_LAT-1];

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
  snap_t                                                   snap_load;
  snap_t                                                   snap_r;
  logic  [ENTRIES-1:0]                                     snap_nxt;
  logic  [ENTRIES-1:0]                                     live;
  logic  [ENTRIES-1:0][MAX_SEGMENTS-1:0]                   dead_view;
  logic  [ENTRIES-1:0][MAX_SEGMENTS-1:0][RING_COUNT_W-1:0] count_view;

  // Region flags and counts through views zero-filled up to the full range
  // of the segment index. They take the registers as they are, because a
  // new pair is never complete.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      dead_view[e]  = MAX_SEGMENTS'(dead_r[e]);
      count_view[e] = (MAX_SEGMENTS * RING_COUNT_W)'(count_r[e]);
    end
  end

  // Taken from the registered table to keep the block-start logic off this
  // path. A run starts at a line start without a restart, where the table's
  // next state differs only in entries that the age test or the live test
  // leaves out anyway. The age test is the early window test's. The live
  // set and the segment are held through a run and triplicated.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      snap_nxt[e] = entry_r[e].state == ENTRY_COMPLETE && entry_r[e].epoch == epoch_r
                    && same_window_nxt[e] && !dead_view[e][i_win_seg];
    end
  end

  assign snap_load = '{live: snap_nxt, block: i_ctx.block_num, seg: i_win_seg};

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

  // Only the run's own region decides whether an entry stays live
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      live[e] = snap_r.live[e] && entry_r[e].state == ENTRY_COMPLETE && !dead_view[e][snap_r.seg];
      o_win_hit[e] = i_win_rd && live[e];
    end
  end

  // Counts of the run's segment
  // Selected into flops, with the segment of a starting run taken from the
  // port, so that they change with the snapshot. The counts of a complete
  // entry never change, and the live set gates them behind the flops.
  logic [SEGMENT_W-1:0] count_seg;

  assign count_seg = i_win_start ? i_win_seg : snap_r.seg;

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      o_live_count[e] <= count_view[e][count_seg];
    end
  end

  assign o_live       = live;
  assign o_snap_block = snap_r.block;
  assign o_snap_seg   = snap_r.seg;

  // ==========================================================================
  // Live blocks by segment
  // ==========================================================================
  logic [ENTRIES-1:0] current;
  logic [MAX_SEGMENTS-1:0][3:0] seg_live_nxt;

  always_comb begin
    seg_live_nxt = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      current[e] = entry_r[e].state == ENTRY_COMPLETE && entry_r[e].epoch == epoch_r
                   && window_r.same_window[e];
    end
    for (int g = 0; g < SEGMENTS; g++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (current[e] && active[g] && !dead_r[e][g]) begin
          seg_live_nxt[g] = seg_live_nxt[g] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_seg_live <= '0;
    end else begin
      o_seg_live <= seg_live_nxt;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (MAX_WINDOW_BLOCKS >= (1 << AGE_LOW_W)) begin : g_age_split_low
    $error("window age split at %0d bits for %0d blocks", AGE_LOW_W, MAX_WINDOW_BLOCKS);
  end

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n [*EDAC_RD_LAT] |=> scat_rd_entry_d[EDAC_RD_LAT-1] == $past(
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
  logic [MAX_SEGMENTS-1:0] check_dead;

  always_comb begin
    check_age  = '0;
    check_dead = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      check_age = i_ctx.block_num - entry_nxt[e].block;
      check_dead = MAX_SEGMENTS'(dead_nxt[e]);
      snap_check[e] = entry_nxt[e].state == ENTRY_COMPLETE && entry_nxt[e].epoch == epoch_nxt
                      && check_age != '0 && int'(check_age) <= WINDOW_BLOCKS
                      && !check_dead[i_win_seg];
    end
  end

  a_snapshot_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_win_start && !(|uncorr) && !(i_sched.line_start && (|i_seg.seg_restart))
    |-> snap_nxt == snap_check);

  // Region flags
  for (genvar e = 0; e < ENTRIES; e++) begin : g_region_check
    for (genvar g = 0; g < SEGMENTS; g++) begin : g_segment
      a_dead_active :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        dead_nxt[e][g] && !dead_now[e][g]
        |-> active[g] || (i_sched.line_start && i_seg.seg_restart[g]))
      else $error("entry %0d region %0d dies outside the active segments", e, g);
    end

    a_dead_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (entry_r[e].state == ENTRY_COMPLETE || entry_r[e].state == ENTRY_DEAD)
      |-> (entry_r[e].state == ENTRY_DEAD) == ((dead_now[e] & active) == active))
    else $error("entry %0d state disagrees with its region flags", e);
  end

  a_block_end_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_block_done && i_sched.line_start))
  else $error("block end in a line start cycle");

  a_win_seg_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_win_start |-> int'(i_win_seg) < SEGMENTS);

  a_mode_at_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sched.line_start && i_seg.segmented != segmented_r |-> i_ctx.line.restart)
  else $error("segment mode changed on a line that is not a restart line");
`endif

endmodule
