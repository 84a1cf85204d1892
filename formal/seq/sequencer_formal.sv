// ============================================================================
// sequencer_formal.sv : proof harness, fixed start latency and schedule
// ============================================================================

module sequencer_formal
  import ino_pkg::*;
#(
  parameter int PIXELS      = 16,
  parameter int DET_BANDS   = 8,
  parameter int LANES       = 4,
  parameter int BLOCK_LINES = 2,
  parameter int SEGMENTS    = 2
) (
  input logic                 i_clk,
  input logic                 i_rst_n,
  input logic                 i_line_acc,
  input line_ctx_t            i_line_ctx,
  input logic                 i_seg_restart_req,
  input logic [SEGMENT_W-1:0] i_seg_restart_seg
);

  localparam int SC = slot_cycles(DET_BANDS, LANES);
  localparam int SCHED_CYCLES = sched_cycles(PIXELS, DET_BANDS, LANES);
  localparam int START_LAT = INGEST_LAT - ACC_LAT;
  localparam int COUNT_W = 20;
  localparam int LINE_MIN = line_min(PIXELS, DET_BANDS, LANES);
  localparam int GAP_OPEN = LINE_MIN - ACC_LAT;
  localparam int START_WAIT = START_LAT - 2;
  localparam int SLOTS = slots_per_line(PIXELS, LANES);
  localparam int RUNS_PER_LINE = runs_per_line(PIXELS, DET_BANDS, LANES);
  localparam int FACTOR_CYCLES = factor_cycles(DET_BANDS);

  sched_t          sched;
  seq_ctx_t        ctx;
  seg_sched_t      seg;
  logic            gap_ok;
  logic     [31:0] line_period;
  logic     [31:0] busy_cycles;
  logic            line_done;

  ino_sequencer #(
    .PIXELS       (PIXELS),
    .DET_BANDS    (DET_BANDS),
    .LANES        (LANES),
    .BLOCK_LINES  (BLOCK_LINES),
    .WINDOW_BLOCKS(2),
    .SEGMENTS     (SEGMENTS)
  ) u_sequencer (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_line_acc       (i_line_acc),
    .i_line_ctx       (i_line_ctx),
    .o_gap_ok         (gap_ok),
    .i_seg_restart_req(i_seg_restart_req),
    .i_seg_restart_seg(i_seg_restart_seg),
    .o_sched          (sched),
    .o_ctx            (ctx),
    .o_seg            (seg),
    .o_line_period    (line_period),
    .o_busy_cycles    (busy_cycles),
    .o_line_done      (line_done)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Reset in the first cycle only. Ingest accepts a line only when gap_ok
  // was high at its last beat, ACC_LAT cycles before line_acc, and a line
  // has at least as many beats as the smallest input (IN_BANDS = DET_BANDS).
  localparam int MIN_BEATS = beats_per_line(PIXELS, DET_BANDS);
  localparam int BEATS_W = $clog2(MIN_BEATS + 1);

  logic               first_r = 1'b1;
  logic [ACC_LAT-1:0] gap_hist_r = '0;
  logic [BEATS_W-1:0] since_acc_r = BEATS_W'(MIN_BEATS);

  always_ff @(posedge i_clk) begin
    first_r    <= 1'b0;
    gap_hist_r <= {gap_hist_r[ACC_LAT-2:0], i_rst_n && gap_ok};
    if (i_line_acc) begin
      since_acc_r <= BEATS_W'(1);
    end else if (since_acc_r != BEATS_W'(MIN_BEATS)) begin
      since_acc_r <= since_acc_r + 1'b1;
    end
  end

  always_comb begin
    assume (i_rst_n == !first_r);
    assume (!i_line_acc || gap_hist_r[ACC_LAT-1]);
    assume (!i_line_acc || (since_acc_r == BEATS_W'(MIN_BEATS)));
  end

  // ==========================================================================
  // Reference schedule
  // ==========================================================================
  logic [START_LAT-1:0] acc_hist_r = '0;
  logic                 ref_run_r = 1'b0;
  logic [  COUNT_W-1:0] ref_count_r = '0;
  logic                 ref_done_r = 1'b0;
  logic                 ref_start;
  logic                 in_flight;

  assign ref_start = acc_hist_r[START_LAT-1];
  assign in_flight = (acc_hist_r[START_LAT-2:0] != '0);

  always_ff @(posedge i_clk) begin
    acc_hist_r <= {acc_hist_r[START_LAT-2:0], i_rst_n && i_line_acc};
    ref_done_r <= ref_run_r && (ref_count_r == COUNT_W'(SCHED_CYCLES - 1));
    if (acc_hist_r[START_LAT-2]) begin
      ref_run_r   <= 1'b1;
      ref_count_r <= '0;
    end else begin
      ref_run_r   <= ref_run_r && (ref_count_r != COUNT_W'(SCHED_CYCLES - 1));
      ref_count_r <= ref_run_r ? ref_count_r + 1'b1 : '0;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (!first_r) begin
      assert (sched.line_start == ref_start);
      assert (sched.run == ref_run_r);
      assert (!sched.run || (32'(sched.slot) * 32'(SC) + 32'(sched.cyc) == 32'(ref_count_r)));
      assert (!sched.run || (sched.cyc < CYC_W'(SC)));
      assert (sched.slot_start == (sched.run && (sched.cyc == '0)));
      assert (sched.run || ((sched.slot == '0) && (sched.cyc == '0)));
      assert (line_done == ref_done_r);
    end
  end

  // ==========================================================================
  // Strengthening for induction
  // ==========================================================================
  // The cycles since the last accepted line tie the pending start, the
  // reference schedule and the gap check together. A line can be accepted
  // while the previous schedule still runs when LINE_MIN is SCHED_CYCLES (the
  // default build), so the previous count is bounded by the gap it had when
  // the line came.
  logic [31:0] since;
  logic        have_line;

  assign since     = u_sequencer.gap_r.since_acc;
  assign have_line = u_sequencer.gap_r.have_line;

  always_comb begin
    if (!first_r) begin
      assert (u_sequencer.gap_r.gap_wait == (have_line && since < 32'(GAP_OPEN)));
      assert (!have_line || since != '0);
      assert (since_acc_r == (have_line ? ((since < 32'(MIN_BEATS)) ? BEATS_W'(since)
                                           : BEATS_W'(MIN_BEATS)) : BEATS_W'(MIN_BEATS)));
      for (int k = 0; k < ACC_LAT; k++) begin
        assert (!gap_hist_r[k] || !have_line || since >= 32'(GAP_OPEN + k + 1)
                || since <= 32'(k + 1));
      end
      assert (have_line || (acc_hist_r == '0 && !ref_run_r && ref_count_r == '0));
      for (int m = 0; m < START_LAT; m++) begin
        if (acc_hist_r[m]) begin
          assert (have_line && since == 32'(m + 1));
          if (m < START_LAT - 1) begin
            assert (!ref_run_r || 32'(ref_count_r) >= 32'(LINE_MIN - START_LAT + m + 1));
          end else begin
            assert (ref_run_r && ref_count_r == '0);
          end
        end
      end
      assert (u_sequencer.start_r.pending == (acc_hist_r[START_LAT-2:0] != '0));
      for (int m = 0; m < START_LAT - 1; m++) begin
        if (acc_hist_r[m]) begin
          assert (u_sequencer.start_r.wait_count == 3'(START_WAIT - m));
        end
      end
      assert (!ref_run_r || in_flight || since == 32'(ref_count_r) + 32'(START_LAT));
      assert (!ref_run_r || ref_count_r < COUNT_W'(SCHED_CYCLES));
      assert (ref_run_r || ref_count_r == '0 || ref_count_r == COUNT_W'(SCHED_CYCLES));
      assert (ref_run_r || ref_count_r != COUNT_W'(SCHED_CYCLES) || in_flight
              || since == 32'(SCHED_CYCLES + START_LAT));
      assert (ref_run_r || ref_done_r == (ref_count_r == COUNT_W'(SCHED_CYCLES)));
      assert (!ref_run_r || !ref_done_r || (ref_start && ref_count_r == '0));
    end
  end

  // ==========================================================================
  // Segment schedule
  // ==========================================================================
  // Segment lengths are odd or even by segment, so the parity of the slots
  // left in a block is checked through the flags that carry it.
  typedef logic [MAX_SEGMENTS-1:0] seg_mask_t;

  function automatic seg_mask_t odd_lengths(input int segments);
    seg_mask_t odd;
    odd = '0;
    for (int g = 0; g < segments; g++) begin
      odd[g] = 1'(seg_slots(SLOTS, segments, g) % 2);
    end
    return odd;
  endfunction

  localparam seg_mask_t ODD_SEGMENTED = odd_lengths(SEGMENTS);
  localparam seg_mask_t ODD_GLOBAL = odd_lengths(1);
  localparam seg_mask_t SEG_MASK = seg_mask_t'((1 << SEGMENTS) - 1);

  logic      lines_odd;
  seg_mask_t odd_length;
  logic      score_last;
  logic      score_odd;
  int        position;
  int        run_slot;

  assign lines_odd  = u_sequencer.u_segments.slot_r.lines_odd;
  assign odd_length = seg.segmented ? ODD_SEGMENTED : ODD_GLOBAL;
  assign score_last = u_sequencer.u_segments.slot_r.score.last;
  assign score_odd  = u_sequencer.u_segments.slot_r.score.odd;
  assign position   = int'(sched.slot) * SC + int'(sched.cyc);
  assign run_slot   = int'(seg.run_seg) - int'(ctx.line_in_block) * RUNS_PER_LINE;

  always_comb begin
    if (!first_r) begin
      // The last slot of a segment in the last line of a block is odd
      assert (!(seg.scat_last && (int'(ctx.line_in_block) == BLOCK_LINES - 1)) || seg.scat_odd);

      // Runs: outside restart lines, only for filled active segments
      assert (!seg.run_start || !ctx.line.restart);
      assert (!seg.run_start || ((seg.run_seg <= seg.last_seg) && seg.filled[seg.run_seg]));

      // Run slot r of a line starts at cycle r x FACTOR_CYCLES with segment
      // line_in_block x RUNS_PER_LINE + r, so a run slot starts one run at most
      assert (!seg.run_start || (sched.run && (run_slot >= 0) && (run_slot < RUNS_PER_LINE)
                                 && (position == run_slot * FACTOR_CYCLES)));

      // Global mode: one run at a block start, every segment index 0
      assert (seg.segmented == ctx.line.segmented);
      assert (seg.segmented || !seg.run_start || (sched.line_start && ctx.block_first));
      assert (seg.segmented || ((seg.last_seg == '0) && (seg.feed_seg == '0)
                                && (seg.score_seg == '0) && (seg.scat_seg == '0)
                                && (seg.run_seg == '0) && (seg.seg_restart == '0)));
      assert (seg.feed_seg <= seg.last_seg);

      // Segment restarts come with the start of a line that is no restart
      assert ((seg.seg_restart == '0)
              || (sched.line_start && !ctx.line.restart && seg.segmented));
      assert ((seg.seg_restart & ~SEG_MASK) == '0);

      // Strengthening
      assert (int'(ctx.line_in_block) < BLOCK_LINES);
      assert (!u_sequencer.perf_r.scheduled || (ctx.block_first == (ctx.line_in_block == '0)));
      assert (u_sequencer.u_segments.slot_r.restart == ctx.line.restart);
      assert (!u_sequencer.perf_r.scheduled
              || (lines_odd == (1'((BLOCK_LINES - 1) % 2) ^ ctx.line_in_block[0])));
      assert (seg.feed_seg == u_sequencer.u_segments.slot_r.feed.seg);
      assert (seg.last_seg == (seg.segmented ? SEGMENT_W'(SEGMENTS - 1) : '0));
      assert (!score_last || (score_odd == !(lines_odd && odd_length[seg.score_seg])));
      assert (!seg.scat_last || (seg.scat_odd == !(lines_odd && odd_length[seg.scat_seg])));
      assert ((seg.filled & ~(seg.segmented ? SEG_MASK : seg_mask_t'(1))) == '0);
      assert (!sched.line_start || seg.score_seg == '0);
      assert (u_sequencer.perf_r.scheduled
              || (!seg.scat_last && !score_last && !seg.run_start && !sched.run));
    end
  end

  // ==========================================================================
  // Release 1.0 run rule in the global mode
  // ==========================================================================
  // The engine counted blocks itself: a restart line clears the count, every
  // block start adds one up to WINDOW_BLOCKS, and a block start with a full
  // count that is no restart line starts the run. The ingest changes the
  // mode only with a restart line.
  localparam int WINDOW = 2;
  localparam int BLOCKS_W = $clog2(MAX_WINDOW_BLOCKS + 1);

  logic                mode_r = 1'b0;
  logic [BLOCKS_W-1:0] engine_blocks_r = '0;
  logic [BLOCKS_W-1:0] engine_base;
  logic                engine_run;
  logic [BLOCKS_W-1:0] fill_0;
  logic                tainted_0;

  assign engine_base = ctx.line.restart ? '0 : engine_blocks_r;
  assign engine_run  = sched.line_start && ctx.block_first && !ctx.line.restart
                       && (int'(engine_blocks_r) >= WINDOW);
  assign fill_0      = u_sequencer.u_segments.fill_r.fill[BLOCKS_W-1:0];
  assign tainted_0   = u_sequencer.u_segments.fill_r.tainted[0];

  always_ff @(posedge i_clk) begin
    if (i_rst_n && i_line_acc) begin
      mode_r <= i_line_ctx.segmented;
    end
    if (i_rst_n && sched.line_start) begin
      engine_blocks_r <= engine_base;
      if (ctx.block_first && (int'(engine_base) < WINDOW)) begin
        engine_blocks_r <= engine_base + 1'b1;
      end
    end
  end

  always_comb begin
    assume (!i_line_acc || i_line_ctx.restart || (i_line_ctx.segmented == mode_r));
    if (!first_r) begin
      assert (seg.segmented || (seg.run_start == engine_run));

      // Strengthening
      assert (mode_r == u_sequencer.pend_ctx_r.segmented);
      assert ((ctx.line.segmented == u_sequencer.pend_ctx_r.segmented)
              || (u_sequencer.pend_ctx_r.restart && u_sequencer.start_r.pending));
      assert (!sched.line_start || seg.segmented || !u_sequencer.perf_r.scheduled
              || (!tainted_0 && (ctx.line.restart ? (fill_0 == '0)
                                 : ctx.block_first ? (fill_0 == engine_blocks_r)
                                 : (int'(engine_blocks_r) == ((int'(fill_0) < WINDOW)
                                                              ? int'(fill_0) + 1 : WINDOW)))));
      assert (int'(engine_blocks_r) <= WINDOW);
      assert (int'(fill_0) <= WINDOW);
      assert (sched.line_start || !u_sequencer.perf_r.scheduled || seg.segmented
              || (!tainted_0 && (int'(engine_blocks_r) == ((int'(fill_0) < WINDOW)
                                                            ? int'(fill_0) + 1 : WINDOW))));
      assert (u_sequencer.perf_r.scheduled || ((engine_blocks_r == '0) && (fill_0 == '0)
                                               && !tainted_0));
    end
  end

  if (RUNS_PER_LINE > 1) begin : g_run_slots
    int left;
    int run_cyc;
    int next_seg;

    assign left     = int'(u_sequencer.u_segments.g_run_slots.run_r.left);
    assign run_cyc  = int'(u_sequencer.u_segments.g_run_slots.run_r.cyc);
    assign next_seg = int'(u_sequencer.u_segments.g_run_slots.run_r.seg);

    always_comb begin
      if (!first_r) begin
        assert (left < RUNS_PER_LINE);
        assert (run_cyc < FACTOR_CYCLES);
        assert ((left == 0) || (sched.run && (position == (RUNS_PER_LINE - 1 - left)
                                              * FACTOR_CYCLES + run_cyc)));
        assert ((left == 0) || (next_seg == int'(ctx.line_in_block) * RUNS_PER_LINE
                                            + RUNS_PER_LINE - left));
      end
    end
  end

endmodule
