// ============================================================================
// sequencer_formal.sv : proof harness, fixed start latency and schedule
// ============================================================================

module sequencer_formal
  import ino_pkg::*;
#(
  parameter int PIXELS      = 16,
  parameter int DET_BANDS   = 8,
  parameter int LANES       = 4,
  parameter int BLOCK_LINES = 2
) (
  input logic      i_clk,
  input logic      i_rst_n,
  input logic      i_line_acc,
  input line_ctx_t i_line_ctx
);

  localparam int SC = slot_cycles(DET_BANDS, LANES);
  localparam int SCHED_CYCLES = sched_cycles(PIXELS, DET_BANDS, LANES);
  localparam int START_LAT = INGEST_LAT - ACC_LAT;
  localparam int COUNT_W = 20;
  localparam int LINE_MIN = line_min(PIXELS, DET_BANDS, LANES);
  localparam int GAP_OPEN = LINE_MIN - ACC_LAT;
  localparam int START_WAIT = START_LAT - 2;

  sched_t          sched;
  seq_ctx_t        ctx;
  logic            gap_ok;
  logic     [31:0] line_period;
  logic     [31:0] busy_cycles;
  logic            line_done;

  ino_sequencer #(
    .PIXELS       (PIXELS),
    .DET_BANDS    (DET_BANDS),
    .LANES        (LANES),
    .BLOCK_LINES  (BLOCK_LINES),
    .WINDOW_BLOCKS(2)
  ) u_sequencer (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_line_acc   (i_line_acc),
    .i_line_ctx   (i_line_ctx),
    .o_gap_ok     (gap_ok),
    .o_sched      (sched),
    .o_ctx        (ctx),
    .o_line_period(line_period),
    .o_busy_cycles(busy_cycles),
    .o_line_done  (line_done)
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

endmodule
