// ============================================================================
// ino_sequencer.sv : line, block and slot timing, overrun check
// ============================================================================

module ino_sequencer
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

    // Ingest
    input  logic      i_line_acc,
    input  line_ctx_t i_line_ctx,
    output logic      o_gap_ok,

    // Factorization engine
    input logic                 i_seg_restart_req,
    input logic [SEGMENT_W-1:0] i_seg_restart_seg,

    // Schedule broadcast
    output sched_t     o_sched,
    output seq_ctx_t   o_ctx,
    output seg_sched_t o_seg,

    // Performance and events
    output logic [31:0] o_line_period,
    output logic [31:0] o_busy_cycles,
    output logic        o_line_done
);

  // ==========================================================================
  // Build constants
  // ==========================================================================
  localparam int SC = slot_cycles(DET_BANDS, LANES);
  localparam int SLOTS = slots_per_line(PIXELS, LANES);
  localparam int SCHED_CYCLES = sched_cycles(PIXELS, DET_BANDS, LANES);
  localparam int LINE_MIN = line_min(PIXELS, DET_BANDS, LANES);
  localparam int END_SLOT = (SCHED_CYCLES - 1) / SC;
  localparam int END_CYC = (SCHED_CYCLES - 1) % SC;
  // line_acc comes ACC_LAT after the last beat and cycle 0 comes INGEST_LAT
  // after it. The wait counter is loaded in the line_acc cycle and line_start
  // is registered when it reaches zero, which takes two cycles off the count.
  localparam int START_WAIT = INGEST_LAT - ACC_LAT - 2;
  localparam int WAIT_W = 3;
  // The gap counter holds the cycles since line_acc, two fewer than the
  // cycles since the last beat.
  localparam int GAP_OPEN = LINE_MIN - ACC_LAT;
  localparam int COUNT_W = 32;
  localparam int LIB_W = 4;

  typedef struct packed {
    logic              pending;
    logic [WAIT_W-1:0] wait_count;
  } start_t;

  typedef struct packed {
    logic               have_line;  // a line was accepted since reset
    logic               gap_wait;   // inverse of gap_ok
    logic [COUNT_W-1:0] since_acc;  // cycles since the last line_acc
    logic [COUNT_W-1:0] period;
  } gap_t;

  typedef struct packed {
    logic               scheduled;   // a line was scheduled since reset
    logic               done;
    logic [COUNT_W-1:0] busy_count;
    logic [COUNT_W-1:0] busy;
  } perf_t;

  // ==========================================================================
  // Triplicated state
  // ==========================================================================
  start_t    start_r;
  start_t    start_nxt;
  line_ctx_t pend_ctx_r;
  sched_t    sched_r;
  sched_t    sched_nxt;
  seq_ctx_t  ctx_r;
  seq_ctx_t  ctx_nxt;
  gap_t      gap_r;
  gap_t      gap_nxt;
  perf_t     perf_r;
  perf_t     perf_nxt;

  ino_tmr_reg #(
      .WIDTH      ($bits(start_t)),
      .RESET_VALUE('0)
  ) u_start_tmr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (start_nxt),
      .o_q    (start_r)
  );

  ino_tmr_reg #(
      .WIDTH      ($bits(line_ctx_t)),
      .RESET_VALUE('0)
  ) u_pend_ctx_tmr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_line_acc),
      .i_d    (i_line_ctx),
      .o_q    (pend_ctx_r)
  );

  ino_tmr_reg #(
      .WIDTH      ($bits(sched_t)),
      .RESET_VALUE('0)
  ) u_sched_tmr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (sched_nxt),
      .o_q    (sched_r)
  );

  ino_tmr_reg #(
      .WIDTH      ($bits(seq_ctx_t)),
      .RESET_VALUE('0)
  ) u_ctx_tmr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (ctx_nxt),
      .o_q    (ctx_r)
  );

  ino_tmr_reg #(
      .WIDTH      ($bits(gap_t)),
      .RESET_VALUE('0)
  ) u_gap_tmr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (gap_nxt),
      .o_q    (gap_r)
  );

  ino_tmr_reg #(
      .WIDTH      ($bits(perf_t)),
      .RESET_VALUE('0)
  ) u_perf_tmr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (perf_nxt),
      .o_q    (perf_r)
  );

  // ==========================================================================
  // Start delay
  // ==========================================================================
  logic start_go;

  assign start_go = start_r.pending && (start_r.wait_count == '0);

  always_comb begin
    start_nxt = start_r;
    if (i_line_acc) begin
      start_nxt.pending    = 1'b1;
      start_nxt.wait_count = WAIT_W'(START_WAIT);
    end else if (start_go) begin
      start_nxt.pending = 1'b0;
    end else if (start_r.pending) begin
      start_nxt.wait_count = start_r.wait_count - 1'b1;
    end
  end

  // ==========================================================================
  // Slot and cycle counters
  // ==========================================================================
  logic sched_end;
  logic slot_wrap;

  assign sched_end = sched_r.run
                     && (sched_r.slot == SLOT_W'(END_SLOT))
                     && (sched_r.cyc == CYC_W'(END_CYC));
  assign slot_wrap = (sched_r.cyc == CYC_W'(SC - 1));

  always_comb begin
    sched_nxt = '0;
    if (start_go) begin
      sched_nxt.run        = 1'b1;
      sched_nxt.line_start = 1'b1;
      sched_nxt.slot_start = 1'b1;
    end else if (sched_r.run && !sched_end) begin
      sched_nxt.run        = 1'b1;
      sched_nxt.slot_start = slot_wrap;
      sched_nxt.slot       = slot_wrap ? sched_r.slot + 1'b1 : sched_r.slot;
      sched_nxt.cyc        = slot_wrap ? '0 : sched_r.cyc + 1'b1;
    end
  end

  // ==========================================================================
  // Line context and block numbering
  // ==========================================================================
  logic new_block;
  logic new_epoch;

  assign new_epoch = pend_ctx_r.restart;
  assign new_block = !perf_r.scheduled
                     || new_epoch
                     || (ctx_r.line_in_block == LIB_W'(BLOCK_LINES - 1));

  always_comb begin
    ctx_nxt = ctx_r;
    if (start_go) begin
      ctx_nxt.line          = pend_ctx_r;
      ctx_nxt.line_num      = perf_r.scheduled ? ctx_r.line_num + 1'b1 : '0;
      ctx_nxt.epoch         = new_epoch ? ctx_r.epoch + 1'b1 : ctx_r.epoch;
      ctx_nxt.line_in_block = new_block ? '0 : ctx_r.line_in_block + 1'b1;
      if (!perf_r.scheduled || new_epoch) begin
        ctx_nxt.block_num = '0;
      end else if (new_block) begin
        ctx_nxt.block_num = ctx_r.block_num + 1'b1;
      end
      ctx_nxt.block_first = new_block;
      ctx_nxt.block_last  = !new_block && (ctx_r.line_in_block == LIB_W'(BLOCK_LINES - 2));
    end
  end

  // ==========================================================================
  // Segments, run slots and window fill
  // ==========================================================================
  logic slot_next;
  logic fresh_line;

  assign slot_next  = sched_r.run && !sched_end && slot_wrap;
  assign fresh_line = !perf_r.scheduled || new_epoch;

  ino_seq_segments #(
      .PIXELS       (PIXELS),
      .DET_BANDS    (DET_BANDS),
      .LANES        (LANES),
      .BLOCK_LINES  (BLOCK_LINES),
      .WINDOW_BLOCKS(WINDOW_BLOCKS),
      .SEGMENTS     (SEGMENTS)
  ) u_segments (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (start_go),
      .i_slot_next      (slot_next),
      .i_fresh          (fresh_line),
      .i_restart        (pend_ctx_r.restart),
      .i_segmented      (pend_ctx_r.segmented),
      .i_line_in_block  (ctx_nxt.line_in_block),
      .i_block_first    (new_block),
      .i_seg_restart_req(i_seg_restart_req),
      .i_seg_restart_seg(i_seg_restart_seg),
      .o_seg            (o_seg)
  );

  // ==========================================================================
  // Overrun gap and line period
  // ==========================================================================
  logic [COUNT_W-1:0] since_inc;

  assign since_inc = (gap_r.since_acc == '1) ? gap_r.since_acc : gap_r.since_acc + 1'b1;

  always_comb begin
    gap_nxt = gap_r;
    if (i_line_acc) begin
      gap_nxt.have_line = 1'b1;
      gap_nxt.gap_wait  = 1'b1;
      gap_nxt.since_acc = COUNT_W'(1);
      if (gap_r.have_line) begin
        gap_nxt.period = gap_r.since_acc;
      end
    end else begin
      gap_nxt.since_acc = since_inc;
      if (since_inc == COUNT_W'(GAP_OPEN)) begin
        gap_nxt.gap_wait = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Busy cycles
  // ==========================================================================
  logic lane_busy;

  assign lane_busy = sched_r.run && (sched_r.slot != '0) && (sched_r.slot <= SLOT_W'(SLOTS));

  always_comb begin
    perf_nxt      = perf_r;
    perf_nxt.done = sched_end;
    if (start_go) begin
      perf_nxt.scheduled  = 1'b1;
      perf_nxt.busy_count = '0;
    end else if (lane_busy) begin
      perf_nxt.busy_count = perf_r.busy_count + 1'b1;
    end
    if (sched_end) begin
      perf_nxt.busy = perf_r.busy_count;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign o_gap_ok      = !gap_r.gap_wait;
  assign o_sched       = sched_r;
  assign o_ctx         = ctx_r;
  assign o_line_period = gap_r.period;
  assign o_busy_cycles = perf_r.busy;
  assign o_line_done   = perf_r.done;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Build ranges
  initial begin
    assert (BLOCK_LINES >= 2 && BLOCK_LINES <= MAX_BLOCK_LINES);
    assert (WINDOW_BLOCKS >= 2 && WINDOW_BLOCKS <= MAX_WINDOW_BLOCKS);
    assert (SC < (1 << CYC_W));
    assert (END_SLOT < (1 << SLOT_W));
    assert (LINE_MIN >= SCHED_CYCLES);
  end

  // Schedules never overlap
  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_go |-> (!sched_r.run || sched_end));

  // A line is accepted only while no start is pending
  a_one_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_line_acc |-> !start_r.pending);

  // Accepted last beat two cycles before line_acc had gap_ok
  a_gap_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n [* 2] ##1 i_line_acc |-> $past(
      o_gap_ok, 2
  ));

  // Slot and cycle ranges
  a_cyc_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sched_r.run |-> (sched_r.cyc < CYC_W'(SC))
                    && (sched_r.slot <= SLOT_W'(END_SLOT)));

  a_idle_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !sched_r.run |-> (sched_r.slot == '0) && (sched_r.cyc == '0)
                     && !sched_r.slot_start);

  a_slot_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sched_r.run |-> (sched_r.slot_start == (sched_r.cyc == '0)));

  // line_start only with run, at cycle 0
  a_line_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sched_r.line_start |-> sched_r.run && (sched_r.slot == '0)
                           && (sched_r.cyc == '0));

  a_block_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(ctx_r.line_in_block) < BLOCK_LINES);

  // Fixed start latency, and a schedule that runs its full length
  a_fixed_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_line_acc |-> ##(INGEST_LAT - ACC_LAT) sched_r.line_start);

  a_start_from_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n [*(INGEST_LAT - ACC_LAT)] ##1 sched_r.line_start
    |-> $past(
      i_line_acc, INGEST_LAT - ACC_LAT
  ));

  a_schedule_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && sched_r.run && !sched_end |=> sched_r.run
      && (sched_r.cyc == (($past(
      sched_r.cyc
  ) == CYC_W'(SC - 1)) ? '0 : $past(
      sched_r.cyc
  ) + 1'b1)));

  a_schedule_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && sched_end |=> o_line_done && (!sched_r.run || sched_r.line_start));

  // Segment schedule follows the scheduled line
  a_seg_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_seg.segmented == ctx_r.line.segmented);

  a_seg_restart_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_seg.seg_restart != '0) |-> sched_r.line_start && !ctx_r.line.restart);

  a_run_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_seg.run_start |-> sched_r.run && !ctx_r.line.restart);
`endif

endmodule
