// ============================================================================
// ino_seq_segments.sv : segment schedule, run slots and window fill
// ============================================================================

module ino_seq_segments
  import ino_pkg::*;
#(
    parameter int PIXELS        = 1024,
    parameter int DET_BANDS     = 64,
    parameter int LANES         = 4,
    parameter int BLOCK_LINES   = 8,
    parameter int WINDOW_BLOCKS = 8,
    parameter int SEGMENTS      = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Schedule steps, one cycle ahead of the broadcast
    input logic       i_start,
    input logic       i_slot_next,
    input logic       i_fresh,
    input logic       i_restart,
    input logic       i_segmented,
    input logic [3:0] i_line_in_block,
    input logic       i_block_first,

    // Segment restart requests
    input logic                 i_seg_restart_req,
    input logic [SEGMENT_W-1:0] i_seg_restart_seg,

    output seg_sched_t o_seg
);

  // ==========================================================================
  // Build constants
  // ==========================================================================
  localparam int SLOTS = slots_per_line(PIXELS, LANES);
  localparam int RUNS_PER_LINE = runs_per_line(PIXELS, DET_BANDS, LANES);
  localparam int FACTOR_CYCLES = factor_cycles(DET_BANDS);
  localparam int FILL_W = $clog2(MAX_WINDOW_BLOCKS + 1);
  localparam int RUN_SEG_W = $clog2(MAX_BLOCK_LINES * RUNS_PER_LINE + 1);
  localparam int RUN_CYC_W = $clog2(FACTOR_CYCLES);
  localparam int RUN_LEFT_W = (RUNS_PER_LINE > 1) ? $clog2(RUNS_PER_LINE) : 1;
  localparam logic [MAX_SEGMENTS-1:0] SEG_MASK = MAX_SEGMENTS'((1 << SEGMENTS) - 1);
  localparam logic LAST_LINE_ODD = 1'((BLOCK_LINES - 1) % 2);

  typedef logic [MAX_SEGMENTS-1:0][SLOT_W-1:0] length_table_t;

  function automatic length_table_t segment_lengths();
    length_table_t lengths;
    lengths = '0;
    for (int g = 0; g < SEGMENTS; g++) begin
      lengths[g] = SLOT_W'(seg_slots(SLOTS, SEGMENTS, g));
    end
    return lengths;
  endfunction

  localparam length_table_t SEG_LENGTH = segment_lengths();

  // ==========================================================================
  // Declarations
  // ==========================================================================
  typedef struct packed {
    logic [SEGMENT_W-1:0] seg;
    logic [SLOT_W-1:0]    left;   // slots of the segment left in the line, q counted
    logic                 first;
  } slot_pos_t;

  typedef struct packed {
    logic first;
    logic last;
    logic odd;
  } slot_flags_t;

  typedef struct packed {
    slot_pos_t   feed;       // pixel slot q
    slot_flags_t score;      // pixel slot q - 1
    logic        lines_odd;  // odd count of block lines after this one
    logic        restart;    // the scheduled line is a restart line
  } slot_state_t;

  // The fill counts are one flat vector, because Verilator 5.052 crashes on
  // a packed array of one element when it builds with --public-flat-rw.
  typedef struct packed {
    logic [SEGMENTS*FILL_W-1:0] fill;
    logic [SEGMENTS-1:0]        tainted;
    logic [SEGMENTS-1:0]        pending;
  } fill_state_t;

  typedef struct packed {
    logic [RUN_LEFT_W-1:0] left;  // run slots still to come in the line
    logic [RUN_CYC_W-1:0]  cyc;   // cycle within the run slot
    logic [RUN_SEG_W-1:0]  seg;   // segment of the next run slot
  } run_state_t;

  slot_state_t                    slot_r;
  slot_state_t                    slot_nxt;
  fill_state_t                    fill_r;
  fill_state_t                    fill_nxt;
  seg_sched_t                     seg_r;
  seg_sched_t                     seg_nxt;

  logic        [MAX_SEGMENTS-1:0] active_nxt;
  logic        [    SEGMENTS-1:0] request;
  logic        [    SEGMENTS-1:0] restart_mask;
  logic        [MAX_SEGMENTS-1:0] filled_nxt;
  logic        [   SEGMENT_W-1:0] last_seg_nxt;
  logic        [   RUN_SEG_W-1:0] first_run_seg;
  logic                           first_run_go;
  logic                           later_run_go;
  logic        [   SEGMENT_W-1:0] later_run_seg;

  logic        [      SLOT_W-1:0] feed_length;
  logic        [      SLOT_W-1:0] next_length;
  logic                           feed_length_odd;
  logic                           feed_end;
  slot_flags_t                    feed_flags;

  // ==========================================================================
  // Triplicated state
  // ==========================================================================
  ino_tmr_reg #(
      .WIDTH      ($bits(slot_state_t)),
      .RESET_VALUE('0)
  ) u_slot_tmr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (slot_nxt),
      .o_q    (slot_r)
  );

  ino_tmr_reg #(
      .WIDTH      ($bits(fill_state_t)),
      .RESET_VALUE('0)
  ) u_fill_tmr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (fill_nxt),
      .o_q    (fill_r)
  );

  // Segment 0 in both masks from reset, like the indices
  localparam seg_sched_t SEG_RESET = '{feed_mask: MAX_SEGMENTS'(1), score_mask: MAX_SEGMENTS'(1),
                                       default: '0};

  ino_tmr_reg #(
      .WIDTH      ($bits(seg_sched_t)),
      .RESET_VALUE(SEG_RESET)
  ) u_seg_tmr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (seg_nxt),
      .o_q    (seg_r)
  );

  // ==========================================================================
  // Segment of the feed slot
  // ==========================================================================
  // The global mode is one segment of SLOTS slots, so the walk never leaves
  // segment 0.
  assign last_seg_nxt = i_segmented ? SEGMENT_W'(SEGMENTS - 1) : '0;
  assign active_nxt = i_segmented ? SEG_MASK : MAX_SEGMENTS'(1);

  assign feed_length = seg_r.segmented ? SEG_LENGTH[slot_r.feed.seg] : SLOT_W'(SLOTS);
  assign next_length = SEG_LENGTH[slot_r.feed.seg+1'b1];
  assign feed_length_odd = feed_length[0];
  assign feed_end = (slot_r.feed.left == SLOT_W'(1));

  // Slots left in the block: left in this line, plus lines_odd x length
  always_comb begin
    feed_flags.first = slot_r.feed.first;
    feed_flags.last  = feed_end;
    feed_flags.odd   = slot_r.feed.left[0] ^ (slot_r.lines_odd & feed_length_odd);
  end

  always_comb begin
    slot_nxt = slot_r;
    if (i_start) begin
      slot_nxt.feed.seg   = '0;
      slot_nxt.feed.left  = i_segmented ? SEG_LENGTH[0] : SLOT_W'(SLOTS);
      slot_nxt.feed.first = 1'b1;
      slot_nxt.score      = '0;
      slot_nxt.lines_odd  = LAST_LINE_ODD ^ i_line_in_block[0];
      slot_nxt.restart    = i_restart;
    end else if (i_slot_next) begin
      slot_nxt.score = feed_flags;
      if (feed_end && (slot_r.feed.seg != seg_r.last_seg)) begin
        slot_nxt.feed.seg   = slot_r.feed.seg + 1'b1;
        slot_nxt.feed.left  = next_length;
        slot_nxt.feed.first = 1'b1;
      end else if (slot_r.feed.left != '0) begin
        slot_nxt.feed.left  = slot_r.feed.left - 1'b1;
        slot_nxt.feed.first = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Window fill and segment restarts
  // ==========================================================================
  // A request in the start cycle itself still reaches the line that starts.
  always_comb begin
    for (int g = 0; g < SEGMENTS; g++) begin
      request[g] = i_seg_restart_req && (i_seg_restart_seg == SEGMENT_W'(g));
    end
  end

  assign restart_mask = (i_fresh || !i_segmented) ? '0 : fill_r.pending | request;

  always_comb begin
    fill_nxt         = fill_r;
    fill_nxt.pending = fill_r.pending | request;
    if (i_start) begin
      fill_nxt.pending = '0;
      if (i_fresh) begin
        fill_nxt.fill    = '0;
        fill_nxt.tainted = '0;
      end else begin
        for (int g = 0; g < SEGMENTS; g++) begin
          if (i_block_first) begin
            if (fill_r.tainted[g]) begin
              fill_nxt.fill[g*FILL_W+:FILL_W] = '0;
            end else if (fill_r.fill[g*FILL_W+:FILL_W] != FILL_W'(WINDOW_BLOCKS)) begin
              fill_nxt.fill[g*FILL_W+:FILL_W] = fill_r.fill[g*FILL_W+:FILL_W] + 1'b1;
            end
            fill_nxt.tainted[g] = 1'b0;
          end
          if (restart_mask[g]) begin
            fill_nxt.fill[g*FILL_W+:FILL_W]    = '0;
            fill_nxt.tainted[g] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    filled_nxt = '0;
    for (int g = 0; g < SEGMENTS; g++) begin
      filled_nxt[g] = active_nxt[g] && (fill_nxt.fill[g*FILL_W+:FILL_W] == FILL_W'(WINDOW_BLOCKS));
    end
  end

  // ==========================================================================
  // Run slots
  // ==========================================================================
  // Run slot 0 opens with the line, so its start is decided with the new
  // fill state. The other slots follow every FACTOR_CYCLES cycles.
  assign first_run_seg = RUN_SEG_W'(i_line_in_block) * RUN_SEG_W'(RUNS_PER_LINE);
  assign first_run_go = !i_restart
                     && (first_run_seg <= RUN_SEG_W'(last_seg_nxt))
                     && filled_nxt[first_run_seg[SEGMENT_W-1:0]];

  if (RUNS_PER_LINE > 1) begin : g_run_slots
    run_state_t run_r;
    run_state_t run_nxt;
    logic       slot_turn;

    ino_tmr_reg #(
        .WIDTH      ($bits(run_state_t)),
        .RESET_VALUE('0)
    ) u_run_tmr (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (1'b1),
        .i_d    (run_nxt),
        .o_q    (run_r)
    );

    assign slot_turn = (run_r.left != '0) && (run_r.cyc == RUN_CYC_W'(FACTOR_CYCLES - 1));

    always_comb begin
      run_nxt = run_r;
      if (i_start) begin
        run_nxt.left = RUN_LEFT_W'(RUNS_PER_LINE - 1);
        run_nxt.cyc  = '0;
        run_nxt.seg  = first_run_seg + 1'b1;
      end else if (slot_turn) begin
        run_nxt.left = run_r.left - 1'b1;
        run_nxt.cyc  = '0;
        run_nxt.seg  = run_r.seg + 1'b1;
      end else if (run_r.left != '0) begin
        run_nxt.cyc = run_r.cyc + 1'b1;
      end
    end

    assign later_run_go = slot_turn
                       && !slot_r.restart
                       && (run_r.seg <= RUN_SEG_W'(seg_r.last_seg))
                       && seg_r.filled[run_r.seg[SEGMENT_W-1:0]];
    assign later_run_seg = run_r.seg[SEGMENT_W-1:0];

`ifndef SYNTHESIS
    // A line never starts before its last run slot
    a_runs_in_line :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (run_r.left == '0));

    a_run_cyc_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(run_r.cyc) < FACTOR_CYCLES);

    // Runs start only where a run slot starts
    a_run_at_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n ##1 o_seg.run_start |-> $past(
        i_start
    ) || (run_r.cyc == '0));
`endif
  end else begin : g_one_run_slot
    assign later_run_go  = 1'b0;
    assign later_run_seg = '0;
  end

  // ==========================================================================
  // Broadcast
  // ==========================================================================
  always_comb begin
    seg_nxt             = seg_r;
    seg_nxt.run_start   = 1'b0;
    seg_nxt.seg_restart = '0;
    if (i_start) begin
      seg_nxt.segmented   = i_segmented;
      seg_nxt.last_seg    = last_seg_nxt;
      seg_nxt.feed_seg    = '0;
      seg_nxt.score_seg   = '0;
      seg_nxt.scat_seg    = '0;
      seg_nxt.feed_mask   = MAX_SEGMENTS'(1);
      seg_nxt.score_mask  = MAX_SEGMENTS'(1);
      seg_nxt.scat_first  = 1'b0;
      seg_nxt.scat_last   = 1'b0;
      seg_nxt.scat_odd    = 1'b0;
      seg_nxt.run_start   = first_run_go;
      seg_nxt.run_seg     = first_run_go ? first_run_seg[SEGMENT_W-1:0] : '0;
      seg_nxt.seg_restart = MAX_SEGMENTS'(restart_mask);
      seg_nxt.filled      = filled_nxt;
    end else begin
      if (i_slot_next) begin
        seg_nxt.feed_seg   = slot_nxt.feed.seg;
        seg_nxt.score_seg  = seg_r.feed_seg;
        seg_nxt.feed_mask  = MAX_SEGMENTS'(1) << slot_nxt.feed.seg;
        seg_nxt.score_mask = seg_r.feed_mask;
        seg_nxt.scat_seg   = seg_r.score_seg;
        seg_nxt.scat_first = slot_r.score.first;
        seg_nxt.scat_last  = slot_r.score.last;
        seg_nxt.scat_odd   = slot_r.score.odd;
      end
      if (later_run_go) begin
        seg_nxt.run_start = 1'b1;
        seg_nxt.run_seg   = later_run_seg;
      end
    end
  end

  assign o_seg = seg_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (SEGMENTS >= 1 && SEGMENTS <= MAX_SEGMENTS);
    assert (SEGMENTS <= SLOTS);
    assert (SLOTS < (1 << SLOT_W));
    assert (RUNS_PER_LINE >= 1);
  end

  // Global mode: one segment, and every segment index 0
  a_global_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_seg.segmented |-> (o_seg.last_seg == '0) && (o_seg.feed_seg == '0)
                         && (o_seg.score_seg == '0) && (o_seg.scat_seg == '0)
                         && (o_seg.run_seg == '0) && (o_seg.seg_restart == '0)
                         && (o_seg.filled[MAX_SEGMENTS-1:1] == '0));

  a_seg_masks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_seg.feed_mask == (MAX_SEGMENTS'(1) << o_seg.feed_seg))
    && (o_seg.score_mask == (MAX_SEGMENTS'(1) << o_seg.score_seg)));

  a_seg_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_seg.feed_seg <= o_seg.last_seg) && (o_seg.score_seg <= o_seg.last_seg)
    && (o_seg.scat_seg <= o_seg.last_seg) && (slot_r.feed.left <= feed_length));

  // Segment restarts come with a line start, never in a restart line
  a_seg_restart_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n ##1 (o_seg.seg_restart != '0) |-> $past(
      i_start
  ) && !slot_r.restart);

  a_seg_restart_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_seg.seg_restart & ~SEG_MASK) == '0);

  // A run starts only for a filled active segment, outside restart lines
  a_run_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_seg.run_start |-> !slot_r.restart && (o_seg.run_seg <= o_seg.last_seg)
                        && o_seg.filled[o_seg.run_seg]);

  a_filled_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n ##1 !$past(
      i_start
  ) |-> $stable(
      o_seg.filled
  ));

  for (genvar g = 0; g < SEGMENTS; g++) begin : g_fill_checks
    a_fill_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_r.fill[g*FILL_W+:FILL_W] <= FILL_W'(WINDOW_BLOCKS));

    // A segment restart leaves its segment tainted until the next block start
    a_restart_taints :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_seg.seg_restart[g] |-> fill_r.tainted[g] && (fill_r.fill[g*FILL_W+:FILL_W] == '0));
  end

  // The last slot of a segment in the last line of a block is odd
  a_last_slot_odd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_r.score.last && (slot_r.lines_odd == 1'b0) |-> slot_r.score.odd);
`endif

endmodule
