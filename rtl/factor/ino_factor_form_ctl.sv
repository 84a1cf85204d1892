// ============================================================================
// ino_factor_form_ctl.sv : form schedule, sequencer and window checks
// ============================================================================

module ino_factor_form_ctl
  import ino_pkg::*;
  import ino_factor_pkg::*;
#(
    parameter  int DET_BANDS     = 64,
    parameter  int COUNT_MAX     = MAX_BLOCK_LINES * MAX_PIXELS * MAX_WINDOW_BLOCKS,
    parameter  int CHUNK_W       = 24,
    parameter  int PRODUCT_DELAY = FMUL_LAT + 2,
    localparam int WORK_AW       = $clog2(work_words(DET_BANDS)),
    localparam int RING_AW       = $clog2(ring_words(DET_BANDS)),
    localparam int BAND_W        = $clog2(DET_BANDS),
    localparam int BAND_CNT_W    = $clog2(DET_BANDS + 1),
    localparam int LANE_W        = $clog2(STAT_LANES),
    localparam int N_W           = $clog2(COUNT_MAX + 1),
    localparam int DIV_X_W       = N_W + 2
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_start,
    input  logic                         i_abort,
    output logic                         o_run,
    output logic                         o_done,
    output logic                         o_low_count,
    // run settings
    input  logic [                 31:0] i_min_count,
    // ring window
    output logic                         o_win_rd,
    output logic [          RING_AW-1:0] o_win_addr,
    input  logic                         i_win_valid,
    input  logic                         i_win_err,
    input  logic [                 31:0] i_win_count,
    input  logic [MAX_WINDOW_BLOCKS-1:0] i_win_mask,
    // window results
    output logic                         o_pass_bad,
    output logic [                 31:0] o_n,
    output logic [          DIV_X_W-1:0] o_n_triple,
    output logic [MAX_WINDOW_BLOCKS-1:0] o_mask,
    // operand stage
    output logic                         o_op_valid,
    output logic                         o_op_sums,
    output logic                         o_op_form,
    output logic                         o_op_diag,
    output logic [      FORM_PART_W-1:0] o_op_part,
    output logic [           LANE_W-1:0] o_op_lane,
    output logic [           BAND_W-1:0] o_op_row,
    output logic [           BAND_W-1:0] o_op_col,
    output logic [          WORK_AW-1:0] o_op_entry,
    // exponent and load
    output logic                         o_set_exp,
    output logic                         o_set_max,
    output logic                         o_set_load,
    // mean divider
    output logic                         o_div_load,
    output logic                         o_div_iterate,
    output logic                         o_div_emit,
    output logic [       BAND_CNT_W-1:0] o_div_band
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int T = tri_entries(DET_BANDS);
  localparam int W_WORDS = w_words(DET_BANDS);
  localparam int SUM_WORDS = DET_BANDS / STAT_LANES;
  localparam int CHUNKS = FACC_W / CHUNK_W;

  // Mean divider, radix 4
  localparam int DIV_STEPS = MU_W / 2;
  localparam int DIV_PERIOD = DIV_STEPS + 1;
  localparam int DIV_STEP_W = $clog2(DIV_PERIOD);

  // ==========================================================================
  // Schedule (cycles after i_start)
  // ==========================================================================
  localparam int OPERAND_DELAY = WIN_RD_LAT + 2;
  localparam int PROD_TO_MAX = CHUNKS + 3;
  localparam int PROD_TO_WRITE = CHUNKS + 4;
  localparam int ISSUE_TO_PROD = OPERAND_DELAY + PRODUCT_DELAY;

  localparam int SAMPLE_CYCLE = 2;
  localparam int SUMS_START = 1;
  localparam int DIAG_START = SUMS_START + SUM_WORDS;
  localparam int DIAG_END = DIAG_START + FORM_PARTS * DET_BANDS;
  localparam int FORM_GAP = 1;
  localparam int FORM_START = DIAG_END + FORM_GAP;
  localparam int FORM_END = FORM_START + FORM_PARTS * T;

  localparam int MAX_READY = DIAG_END - 1 + ISSUE_TO_PROD + PROD_TO_MAX;
  // The first mean is written in the cycle after the low-count decision
  localparam int DIV_START = MAX_READY - DIV_PERIOD - 1;
  localparam int EXP_READY = MAX_READY + 1;
  localparam int LOAD_READY = MAX_READY + 3;
  localparam int FORM_FIRST_SCALE = FORM_START + FORM_PARTS - 1 + ISSUE_TO_PROD + CHUNKS + 1;
  localparam int FORM_FIRST_WRITE = FORM_START + FORM_PARTS - 1 + ISSUE_TO_PROD + PROD_TO_WRITE;
  localparam int FORM_LAST = FORM_END - 1 + ISSUE_TO_PROD + PROD_TO_WRITE;
  localparam int MEAN_FIRST = DIV_START + DIV_PERIOD + 2;
  localparam int MEAN_LAST = DIV_START + DIV_PERIOD * DET_BANDS + 3;
  localparam int PASS_CYCLES = fact_pass_cycles(DET_BANDS);
  localparam int CYCLE_W = $clog2(PASS_CYCLES + 1);

  // ==========================================================================
  // Types
  // ==========================================================================
  typedef enum logic [2:0] {
    PHASE_IDLE  = 3'd0,
    PHASE_SUMS  = 3'd1,
    PHASE_DIAG  = 3'd2,
    PHASE_GAP   = 3'd3,
    PHASE_FORM  = 3'd4,
    PHASE_DRAIN = 3'd5
  } phase_e;

  typedef struct packed {
    logic                   busy;
    phase_e                 phase;
    logic [CYCLE_W-1:0]     cycle;
    logic [FORM_PART_W-1:0] part;
    logic [BAND_W-1:0]      row;
    logic [BAND_W-1:0]      col;
    logic [WORK_AW-1:0]     entry;
    logic                   div_run;
    logic [BAND_CNT_W-1:0]  div_band;
    logic [DIV_STEP_W-1:0]  div_step;
  } seq_t;

  // Window count and its triple, for the mean divider
  typedef struct packed {
    logic [31:0]        n;
    logic [DIV_X_W-1:0] n_triple;
  } count_t;

  // Ring read, followed to the operand stage
  typedef struct packed {
    logic                   valid;
    logic                   sums;
    logic                   form;
    logic                   diag;
    logic [FORM_PART_W-1:0] part;
    logic [LANE_W-1:0]      lane;
    logic [BAND_W-1:0]      row;
    logic [BAND_W-1:0]      col;
    logic [WORK_AW-1:0]     entry;
  } read_tag_t;

  // ==========================================================================
  // Sequencer (TMR)
  // ==========================================================================
  seq_t                    seq_r;
  seq_t                    seq_nxt;
  read_tag_t               issue_tag;
  logic                    issue_rd;
  logic      [RING_AW-1:0] issue_addr;
  logic                    low_now;
  logic                    done_now;
  logic                    low_hit;
  logic                    ring_bad;

  ino_tmr_reg #(
      .WIDTH      ($bits(seq_t)),
      .RESET_VALUE('0)
  ) u_seq_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (seq_nxt),
      .o_q    (seq_r)
  );

  always_comb begin
    seq_nxt    = seq_r;
    issue_tag  = '0;
    issue_rd   = 1'b0;
    issue_addr = '0;
    low_now    = 1'b0;
    done_now   = 1'b0;

    if (seq_r.busy) begin
      seq_nxt.cycle = seq_r.cycle + 1'b1;

      // reads and multiplier operations
      unique case (seq_r.phase)
        PHASE_SUMS: begin
          issue_rd        = 1'b1;
          issue_addr      = RING_AW'(W_WORDS) + RING_AW'(seq_r.entry);
          issue_tag.sums  = 1'b1;
          issue_tag.entry = seq_r.entry;
          seq_nxt.entry   = seq_r.entry + 1'b1;
        end
        PHASE_DIAG: begin
          issue_rd        = seq_r.part == FORM_PART_LOW;
          issue_addr      = RING_AW'(seq_r.entry >> LANE_W);
          issue_tag.valid = 1'b1;
          issue_tag.diag  = 1'b1;
          issue_tag.part  = seq_r.part;
          issue_tag.lane  = seq_r.entry[LANE_W-1:0];
          issue_tag.row   = seq_r.row;
          issue_tag.col   = seq_r.row;
          issue_tag.entry = seq_r.entry;
          if (seq_r.part == FORM_PART_SUMS) begin
            seq_nxt.part  = FORM_PART_LOW;
            seq_nxt.entry = seq_r.entry + WORK_AW'(seq_r.row) + WORK_AW'(2);
            seq_nxt.row   = seq_r.row + 1'b1;
          end else begin
            seq_nxt.part = seq_r.part + 1'b1;
          end
        end
        PHASE_FORM: begin
          issue_rd        = seq_r.part == FORM_PART_LOW && seq_r.entry[LANE_W-1:0] == '0;
          issue_addr      = RING_AW'(seq_r.entry >> LANE_W);
          issue_tag.valid = 1'b1;
          issue_tag.form  = 1'b1;
          issue_tag.diag  = seq_r.row == seq_r.col;
          issue_tag.part  = seq_r.part;
          issue_tag.lane  = seq_r.entry[LANE_W-1:0];
          issue_tag.row   = seq_r.row;
          issue_tag.col   = seq_r.col;
          issue_tag.entry = seq_r.entry;
          if (seq_r.part == FORM_PART_SUMS) begin
            seq_nxt.part  = FORM_PART_LOW;
            seq_nxt.entry = seq_r.entry + 1'b1;
            if (seq_r.col == seq_r.row) begin
              seq_nxt.row = seq_r.row + 1'b1;
              seq_nxt.col = '0;
            end else begin
              seq_nxt.col = seq_r.col + 1'b1;
            end
          end else begin
            seq_nxt.part = seq_r.part + 1'b1;
          end
        end
        default: ;
      endcase

      // phase boundaries
      if (int'(seq_r.cycle) == DIAG_START - 1) begin
        seq_nxt.phase = PHASE_DIAG;
        seq_nxt.part  = FORM_PART_LOW;
        seq_nxt.row   = '0;
        seq_nxt.col   = '0;
        seq_nxt.entry = '0;
      end
      if (int'(seq_r.cycle) == DIAG_END - 1) begin
        seq_nxt.phase = PHASE_GAP;
      end
      if (int'(seq_r.cycle) == FORM_START - 1) begin
        seq_nxt.phase = PHASE_FORM;
        seq_nxt.part  = FORM_PART_LOW;
        seq_nxt.row   = '0;
        seq_nxt.col   = '0;
        seq_nxt.entry = '0;
      end
      if (int'(seq_r.cycle) == FORM_END - 1) begin
        seq_nxt.phase = PHASE_DRAIN;
      end

      // mean divider: DIV_PERIOD cycles a band, then one cycle to hand over
      // the last quotient
      if (int'(seq_r.cycle) == DIV_START - 1) begin
        seq_nxt.div_run  = 1'b1;
        seq_nxt.div_band = '0;
        seq_nxt.div_step = '0;
      end
      if (seq_r.div_run) begin
        if (int'(seq_r.div_step) == DIV_STEPS) begin
          seq_nxt.div_step = '0;
          seq_nxt.div_band = seq_r.div_band + 1'b1;
        end else begin
          seq_nxt.div_step = seq_r.div_step + 1'b1;
        end
        if (int'(seq_r.div_band) == DET_BANDS) begin
          seq_nxt.div_run = 1'b0;
        end
      end

      // end of step 1 and end of the pass
      if (int'(seq_r.cycle) == MAX_READY && low_hit) begin
        seq_nxt = '0;
        low_now = 1'b1;
      end
      if (int'(seq_r.cycle) == PASS_CYCLES - 1) begin
        seq_nxt  = '0;
        done_now = 1'b1;
      end
    end

    if (i_start) begin
      seq_nxt       = '0;
      seq_nxt.busy  = 1'b1;
      seq_nxt.phase = PHASE_SUMS;
      seq_nxt.cycle = CYCLE_W'(SUMS_START);
    end
    if (i_abort) begin
      seq_nxt  = '0;
      low_now  = 1'b0;
      done_now = 1'b0;
    end
  end

  // Every output register and pipeline stage is cleared when the unit will
  // be idle in the next cycle
  assign o_run = seq_nxt.busy;

  // ==========================================================================
  // Window count, mask and ring errors
  // ==========================================================================
  count_t                         count_r;
  count_t                         count_nxt;
  logic   [              N_W-1:0] win_count;
  logic                           count_low_nxt;
  logic                           count_low_r;
  logic   [MAX_WINDOW_BLOCKS-1:0] mask_r;
  logic                           err_seen_r;
  logic                           mask_moved_r;
  logic                           pass_bad_r;
  logic                           sample_now;
  logic                           mask_differs;

  // Sampled two cycles after the start, so that a start in the cycle of the
  // ring snapshot reads the new live set
  assign sample_now   = seq_r.busy && int'(seq_r.cycle) == SAMPLE_CYCLE;
  assign mask_differs = seq_r.busy && int'(seq_r.cycle) > SAMPLE_CYCLE && i_win_mask != mask_r;
  assign ring_bad     = err_seen_r || mask_moved_r;
  assign low_hit      = count_low_r && !ring_bad;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r       <= '0;
      err_seen_r   <= 1'b0;
      mask_moved_r <= 1'b0;
      pass_bad_r   <= 1'b0;
    end else begin
      if (sample_now) begin
        mask_r <= i_win_mask;
      end
      if (seq_r.busy && i_win_valid && i_win_err) begin
        err_seen_r <= 1'b1;
      end
      if (mask_differs) begin
        mask_moved_r <= 1'b1;
      end
      if (done_now) begin
        pass_bad_r <= ring_bad;
      end
      if (i_start) begin
        err_seen_r   <= 1'b0;
        mask_moved_r <= 1'b0;
        pass_bad_r   <= 1'b0;
      end
    end
  end

  // Count and low-count flag (TMR). One upset here could end the run as a
  // false low count, which restarts the statistics.
  assign win_count          = i_win_count[N_W-1:0];
  assign count_nxt.n        = i_win_count;
  assign count_nxt.n_triple = DIV_X_W'(win_count) + DIV_X_W'({win_count, 1'b0});
  assign count_low_nxt      = count_r.n == '0 || count_r.n < i_min_count;

  ino_tmr_reg #(
      .WIDTH      ($bits(count_t)),
      .RESET_VALUE('0)
  ) u_count_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (sample_now),
      .i_d    (count_nxt),
      .o_q    (count_r)
  );

  ino_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_count_low_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (count_low_nxt),
      .o_q    (count_low_r)
  );

  assign o_pass_bad = pass_bad_r;
  assign o_n        = count_r.n;
  assign o_n_triple = count_r.n_triple;
  assign o_mask     = mask_r;

  // ==========================================================================
  // Ring reads and read pipeline
  // ==========================================================================
  logic                          win_rd_r;
  logic      [      RING_AW-1:0] win_addr_r;
  read_tag_t [OPERAND_DELAY-1:0] read_pipe_r;
  read_tag_t                     op_tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !o_run) begin
      win_rd_r    <= 1'b0;
      win_addr_r  <= '0;
      read_pipe_r <= '0;
    end else begin
      win_rd_r    <= issue_rd;
      win_addr_r  <= issue_rd ? issue_addr : '0;
      read_pipe_r <= {read_pipe_r[OPERAND_DELAY-2:0], issue_tag};
    end
  end

  assign op_tag        = read_pipe_r[OPERAND_DELAY-1];

  assign o_win_rd      = win_rd_r;
  assign o_win_addr    = win_addr_r;
  assign o_op_valid    = op_tag.valid;
  assign o_op_sums     = op_tag.sums;
  assign o_op_form     = op_tag.form;
  assign o_op_diag     = op_tag.diag;
  assign o_op_part     = op_tag.part;
  assign o_op_lane     = op_tag.lane;
  assign o_op_row      = op_tag.row;
  assign o_op_col      = op_tag.col;
  assign o_op_entry    = op_tag.entry;

  // ==========================================================================
  // Step strobes
  // ==========================================================================
  assign o_set_exp     = seq_r.busy && int'(seq_r.cycle) == MAX_READY;
  assign o_set_max     = seq_r.busy && int'(seq_r.cycle) == EXP_READY;
  assign o_set_load    = seq_r.busy && int'(seq_r.cycle) == LOAD_READY - 1;

  assign o_div_load    = seq_r.div_run && seq_r.div_step == '0 && int'(seq_r.div_band) != DET_BANDS;
  assign o_div_iterate = seq_r.div_run && seq_r.div_step != '0;
  assign o_div_emit    = seq_r.div_run && seq_r.div_step == '0 && seq_r.div_band != '0;
  assign o_div_band    = seq_r.div_band;

  // ==========================================================================
  // Done and low count
  // ==========================================================================
  logic done_r;
  logic low_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r      <= 1'b0;
      low_count_r <= 1'b0;
    end else begin
      done_r      <= done_now;
      low_count_r <= low_now;
    end
  end

  assign o_done      = done_r;
  assign o_low_count = low_count_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (PASS_CYCLES != ((FORM_LAST > MEAN_LAST) ? FORM_LAST : MEAN_LAST) + 1) begin : g_bad_length
    $error("fact_pass_cycles(%0d) = %0d disagrees with the schedule", DET_BANDS, PASS_CYCLES);
  end
  if (FORM_FIRST_SCALE < EXP_READY || FORM_FIRST_SCALE + 1 < LOAD_READY) begin : g_bad_gap
    $error("step 2 reaches the scale stage before e and the load");
  end
  if (FORM_FIRST_WRITE <= MAX_READY || MEAN_FIRST <= MAX_READY) begin : g_bad_early_write
    $error("work RAM written before the low-count decision");
  end
  if (DIV_START < FORM_START) begin : g_bad_mean_start
    $error("mean divider starts before step 2");
  end
  if (CHUNKS > FORM_PARTS) begin : g_bad_chunks
    $error("one chunk stage cannot serve entries %0d cycles apart", FORM_PARTS);
  end

`ifndef SYNTHESIS
  // Pass age, counted apart from the sequencer
  logic [CYCLE_W:0] check_age_r;
  logic             check_live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_age_r  <= '0;
      check_live_r <= 1'b0;
    end else begin
      if (check_live_r) begin
        check_age_r <= check_age_r + 1'b1;
      end
      if (i_abort || o_low_count || o_done) begin
        check_live_r <= 1'b0;
      end
      if (i_start) begin
        check_age_r  <= 1;
        check_live_r <= 1'b1;
      end
    end
  end

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !seq_r.busy);

  a_done_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> check_live_r && int'(check_age_r) == PASS_CYCLES);

  a_done_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (check_live_r && int'(check_age_r) == PASS_CYCLES) |-> o_done);

  a_low_count_at_step_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_low_count |-> check_live_r && int'(check_age_r) == MAX_READY + 1 && !o_done);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sample_now |-> i_win_count <= 32'(COUNT_MAX));
`endif

endmodule
