// ============================================================================
// ino_factor_form.sv : window collect, scaled loaded form, mean divider
// ============================================================================

module ino_factor_form
  import ino_pkg::*;
  import ino_factor_pkg::*;
#(
    parameter  int DET_BANDS = 64,
    localparam int WORK_AW   = $clog2(work_words(DET_BANDS)),
    localparam int RING_AW   = $clog2(ring_words(DET_BANDS))
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_start,
    input  logic                                           i_abort,
    output logic                                           o_done,
    // shared multiplier
    output logic signed [           FMUL_W-1:0]            o_mul_a,
    output logic signed [           FMUL_W-1:0]            o_mul_b,
    input  logic signed [          FPROD_W-1:0]            i_mul_p,
    // work RAM
    output logic                                           o_ram_req,
    output logic                                           o_ram_we,
    output logic        [          WORK_AW-1:0]            o_ram_addr,
    output logic        [           WORK_W-1:0]            o_ram_wdata,
    input  logic                                           i_ram_rvalid,
    input  logic        [           WORK_W-1:0]            i_ram_rdata,
    // row cache
    output logic                                           o_cache_we,
    output logic        [                  5:0]            o_cache_widx,
    output logic        [           WORK_W-1:0]            o_cache_wdata,
    output logic        [                  5:0]            o_cache_ridx,
    input  logic        [           WORK_W-1:0]            i_cache_rdata,
    // run settings
    input  logic        [          SHIFT_W-1:0]            i_load_shift,
    input  logic        [                 31:0]            i_min_count,
    // ring window
    output logic                                           o_win_rd,
    output logic        [          RING_AW-1:0]            o_win_addr,
    input  logic                                           i_win_valid,
    input  logic        [       STAT_LANES-1:0][WIN_W-1:0] i_win_data,
    input  logic                                           i_win_err,
    input  logic        [                 31:0]            i_win_count,
    input  logic        [MAX_WINDOW_BLOCKS-1:0]            i_win_mask,
    // pass results
    output logic                                           o_low_count,
    output logic                                           o_pass_bad,
    output logic        [                 31:0]            o_n,
    output logic signed [           FEXP_W-1:0]            o_e,
    output logic        [MAX_WINDOW_BLOCKS-1:0]            o_mask
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int T = tri_entries(DET_BANDS);
  localparam int W_WORDS = w_words(DET_BANDS);
  localparam int SUM_WORDS = DET_BANDS / STAT_LANES;
  localparam int BAND_W = $clog2(DET_BANDS);
  localparam int BAND_CNT_W = $clog2(DET_BANDS + 1);
  localparam int LANE_W = $clog2(STAT_LANES);

  // Window formats
  localparam int COUNT_MAX = MAX_BLOCK_LINES * MAX_PIXELS * MAX_WINDOW_BLOCKS;
  localparam int N_W = $clog2(COUNT_MAX + 1);
  localparam int SUM_W = N_W + X_W;
  localparam int S_LOW_W = SUM_W;
  localparam int S_HIGH_W = WIN_W - S_LOW_W;
  localparam int HALF_W = FACC_W / 2;
  localparam int CHUNK_W = 24;
  localparam int CHUNKS = FACC_W / CHUNK_W;
  localparam int SEG_W = CHUNK_W / 2;
  localparam int SEGS = FACC_W / SEG_W;
  localparam int LOAD_LOW_W = WORK_W / 2;

  // Scaling shifts A << LEFT_MAX right by 2 * half, where e = 2 * half - LEFT_MAX
  localparam int E_TARGET = 29;
  localparam int LEFT_MAX = E_TARGET - 1;
  localparam int WIDE_W = FACC_W + LEFT_MAX;
  localparam int HALF_SH_W = $clog2((FACC_W + LEFT_MAX) / 2);
  localparam int BITLEN_W = $clog2(FACC_W + 1);

  // Mean divider, radix 4
  localparam int DIV_STEPS = MU_W / 2;
  localparam int DIV_PERIOD = DIV_STEPS + 1;
  localparam int DIV_STEP_W = $clog2(DIV_PERIOD);
  localparam int DIV_X_W = N_W + 2;

  // Multiplier parts of one entry
  localparam int PARTS = 3;
  localparam int PART_W = 2;
  localparam logic [PART_W-1:0] PART_LOW = 2'd0;  // n x S[34:0]
  localparam logic [PART_W-1:0] PART_HIGH = 2'd1;  // n x S[51:35]
  localparam logic [PART_W-1:0] PART_SUMS = 2'd2;  // s_i x s_j

  // ==========================================================================
  // Schedule (cycles after i_start)
  // ==========================================================================
  localparam int OPERAND_DELAY = WIN_RD_LAT + 2;
  localparam int PRODUCT_DELAY = FMUL_LAT + 2;
  localparam int PROD_TO_MAX = CHUNKS + 3;
  localparam int PROD_TO_WRITE = CHUNKS + 4;
  localparam int ISSUE_TO_PROD = OPERAND_DELAY + PRODUCT_DELAY;

  localparam int SAMPLE_CYCLE = 2;
  localparam int SUMS_START = 1;
  localparam int DIAG_START = SUMS_START + SUM_WORDS;
  localparam int DIAG_END = DIAG_START + PARTS * DET_BANDS;
  localparam int FORM_GAP = 1;
  localparam int FORM_START = DIAG_END + FORM_GAP;
  localparam int FORM_END = FORM_START + PARTS * T;

  localparam int MAX_READY = DIAG_END - 1 + ISSUE_TO_PROD + PROD_TO_MAX;
  // The first mean is written in the cycle after the low-count decision
  localparam int DIV_START = MAX_READY - DIV_PERIOD - 1;
  localparam int EXP_READY = MAX_READY + 1;
  localparam int LOAD_READY = MAX_READY + 3;
  localparam int FORM_FIRST_SCALE = FORM_START + PARTS - 1 + ISSUE_TO_PROD + CHUNKS + 1;
  localparam int FORM_FIRST_WRITE = FORM_START + PARTS - 1 + ISSUE_TO_PROD + PROD_TO_WRITE;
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
    logic                  busy;
    phase_e                phase;
    logic [CYCLE_W-1:0]    cycle;
    logic [PART_W-1:0]     part;
    logic [BAND_W-1:0]     row;
    logic [BAND_W-1:0]     col;
    logic [WORK_AW-1:0]    entry;
    logic                  div_run;
    logic [BAND_CNT_W-1:0] div_band;
    logic [DIV_STEP_W-1:0] div_step;
  } seq_t;

  // Ring read, followed to the operand stage
  typedef struct packed {
    logic               valid;
    logic               sums;
    logic               form;
    logic               diag;
    logic [PART_W-1:0]  part;
    logic [LANE_W-1:0]  lane;
    logic [BAND_W-1:0]  row;
    logic [BAND_W-1:0]  col;
    logic [WORK_AW-1:0] entry;
  } read_tag_t;

  // Multiplier operation, followed to its product
  typedef struct packed {
    logic               valid;
    logic               form;
    logic               diag;
    logic [PART_W-1:0]  part;
    logic [WORK_AW-1:0] entry;
  } prod_tag_t;

  // Formed entry
  typedef struct packed {
    logic               valid;
    logic               form;
    logic               diag;
    logic [WORK_AW-1:0] entry;
  } entry_tag_t;

  // Am write
  typedef struct packed {
    logic               valid;
    logic               diag;
    logic [WORK_AW-1:0] entry;
  } write_tag_t;

  // ==========================================================================
  // Functions
  // ==========================================================================
  function automatic logic [BITLEN_W-1:0] bit_length(input logic [FACC_W-1:0] value);
    logic [BITLEN_W-1:0] length;
    length = '0;
    for (int k = 0; k < FACC_W; k++) begin
      if (value[k]) begin
        length = BITLEN_W'(k + 1);
      end
    end
    return length;
  endfunction

  // A >> e for e = 2 * half - LEFT_MAX, low WORK_W bits
  function automatic logic [WORK_W-1:0] scale(input logic signed [FACC_W-1:0] value,
                                              input logic [HALF_SH_W-1:0] half);
    logic signed [WIDE_W-1:0] wide;
    wide = {value, LEFT_MAX'(0)};
    wide = wide >>> {half, 1'b0};
    return wide[WORK_W-1:0];
  endfunction

  // ==========================================================================
  // Sequencer (TMR)
  // ==========================================================================
  seq_t                    seq_r;
  seq_t                    seq_nxt;
  read_tag_t               issue_tag;
  logic                    issue_rd;
  logic      [RING_AW-1:0] issue_addr;
  logic                    run_nxt;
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
          issue_rd        = seq_r.part == PART_LOW;
          issue_addr      = RING_AW'(seq_r.entry >> LANE_W);
          issue_tag.valid = 1'b1;
          issue_tag.diag  = 1'b1;
          issue_tag.part  = seq_r.part;
          issue_tag.lane  = seq_r.entry[LANE_W-1:0];
          issue_tag.row   = seq_r.row;
          issue_tag.col   = seq_r.row;
          issue_tag.entry = seq_r.entry;
          if (seq_r.part == PART_SUMS) begin
            seq_nxt.part  = PART_LOW;
            seq_nxt.entry = seq_r.entry + WORK_AW'(seq_r.row) + WORK_AW'(2);
            seq_nxt.row   = seq_r.row + 1'b1;
          end else begin
            seq_nxt.part = seq_r.part + 1'b1;
          end
        end
        PHASE_FORM: begin
          issue_rd        = seq_r.part == PART_LOW && seq_r.entry[LANE_W-1:0] == '0;
          issue_addr      = RING_AW'(seq_r.entry >> LANE_W);
          issue_tag.valid = 1'b1;
          issue_tag.form  = 1'b1;
          issue_tag.diag  = seq_r.row == seq_r.col;
          issue_tag.part  = seq_r.part;
          issue_tag.lane  = seq_r.entry[LANE_W-1:0];
          issue_tag.row   = seq_r.row;
          issue_tag.col   = seq_r.col;
          issue_tag.entry = seq_r.entry;
          if (seq_r.part == PART_SUMS) begin
            seq_nxt.part  = PART_LOW;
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
        seq_nxt.part  = PART_LOW;
        seq_nxt.row   = '0;
        seq_nxt.col   = '0;
        seq_nxt.entry = '0;
      end
      if (int'(seq_r.cycle) == DIAG_END - 1) begin
        seq_nxt.phase = PHASE_GAP;
      end
      if (int'(seq_r.cycle) == FORM_START - 1) begin
        seq_nxt.phase = PHASE_FORM;
        seq_nxt.part  = PART_LOW;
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
  assign run_nxt = seq_nxt.busy;

  // ==========================================================================
  // Window count, mask and ring errors
  // ==========================================================================
  logic [                 31:0] n_r;
  logic [          DIV_X_W-1:0] n_triple_r;
  logic [MAX_WINDOW_BLOCKS-1:0] mask_r;
  logic                         err_seen_r;
  logic                         mask_moved_r;
  logic                         pass_bad_r;
  logic                         count_low_r;
  logic                         sample_now;
  logic                         mask_differs;

  // Sampled two cycles after the start, so that a start in the cycle of the
  // ring snapshot reads the new live set
  assign sample_now   = seq_r.busy && int'(seq_r.cycle) == SAMPLE_CYCLE;
  assign mask_differs = seq_r.busy && int'(seq_r.cycle) > SAMPLE_CYCLE && i_win_mask != mask_r;
  assign ring_bad     = err_seen_r || mask_moved_r;
  assign low_hit      = count_low_r && !ring_bad;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      n_r          <= '0;
      n_triple_r   <= '0;
      mask_r       <= '0;
      err_seen_r   <= 1'b0;
      mask_moved_r <= 1'b0;
      pass_bad_r   <= 1'b0;
      count_low_r  <= 1'b0;
    end else begin
      count_low_r <= n_r == '0 || n_r < i_min_count;
      if (sample_now) begin
        n_r        <= i_win_count;
        n_triple_r <= DIV_X_W'(i_win_count[N_W-1:0]) + DIV_X_W'({i_win_count[N_W-1:0], 1'b0});
        mask_r     <= i_win_mask;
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

  // ==========================================================================
  // Ring reads and read pipeline
  // ==========================================================================
  logic                                     win_rd_r;
  logic      [      RING_AW-1:0]            win_addr_r;
  read_tag_t [OPERAND_DELAY-1:0]            read_pipe_r;
  logic      [   STAT_LANES-1:0][WIN_W-1:0] win_word_r;
  read_tag_t                                op_tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !run_nxt) begin
      win_rd_r    <= 1'b0;
      win_addr_r  <= '0;
      read_pipe_r <= '0;
    end else begin
      win_rd_r    <= issue_rd;
      win_addr_r  <= issue_rd ? issue_addr : '0;
      read_pipe_r <= {read_pipe_r[OPERAND_DELAY-2:0], issue_tag};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_win_valid) begin
      win_word_r <= i_win_data;
    end
  end

  assign op_tag = read_pipe_r[OPERAND_DELAY-1];

  // ==========================================================================
  // Band sums
  // ==========================================================================
  logic [DET_BANDS-1:0][SUM_W-1:0] sum_r;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < DET_BANDS; b++) begin
      if (op_tag.sums && int'(op_tag.entry) == b / STAT_LANES) begin
        sum_r[b] <= win_word_r[b%STAT_LANES][SUM_W-1:0];
      end
    end
  end

  // Bands past DET_BANDS read zero
  logic [(1<<BAND_W)-1:0][SUM_W-1:0] sum_read;

  assign sum_read = ((1 << BAND_W) * SUM_W)'(sum_r);

  // ==========================================================================
  // Operand stage
  // ==========================================================================
  logic        [        WIN_W-1:0] op_window;
  logic signed [       FMUL_W-1:0] op_a;
  logic signed [       FMUL_W-1:0] op_b;
  logic signed [       FMUL_W-1:0] mul_a_r;
  logic signed [       FMUL_W-1:0] mul_b_r;
  prod_tag_t                       op_prod_tag;
  prod_tag_t   [PRODUCT_DELAY-1:0] mul_pipe_r;

  always_comb begin
    op_window = win_word_r[op_tag.lane];
    unique case (op_tag.part)
      PART_LOW: begin
        op_a = FMUL_W'(n_r);
        op_b = FMUL_W'(op_window[S_LOW_W-1:0]);
      end
      PART_HIGH: begin
        op_a = FMUL_W'(n_r);
        op_b = FMUL_W'(op_window[WIN_W-1:S_LOW_W]);
      end
      default: begin
        op_a = FMUL_W'(sum_read[op_tag.row]);
        op_b = FMUL_W'(sum_read[op_tag.col]);
      end
    endcase
    op_prod_tag.valid = op_tag.valid;
    op_prod_tag.form  = op_tag.form;
    op_prod_tag.diag  = op_tag.diag;
    op_prod_tag.part  = op_tag.part;
    op_prod_tag.entry = op_tag.entry;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !run_nxt) begin
      mul_a_r    <= '0;
      mul_b_r    <= '0;
      mul_pipe_r <= '0;
    end else begin
      mul_a_r    <= op_tag.valid ? op_a : '0;
      mul_b_r    <= op_tag.valid ? op_b : '0;
      mul_pipe_r <= {mul_pipe_r[PRODUCT_DELAY-2:0], op_prod_tag};
    end
  end

  assign o_mul_a = mul_a_r;
  assign o_mul_b = mul_b_r;

  // ==========================================================================
  // A = n S - s_i s_j
  // ==========================================================================
  // The products are reduced to a carry-save pair, n S_low + (n S_high << 35)
  // + ~(s_i s_j) + 1. Every SEG_W-bit segment of the pair is added on its
  // own as it is loaded, keeping its generate and propagate bits. The
  // segments then shift down CHUNK_W bits a cycle, the carry passes through
  // two segments and is added in, and A shifts in from the top. A carry
  // never ripples through more than one segment in a cycle. One chunk stage
  // serves every entry, since entries come PARTS cycles apart.
  logic signed [FPROD_W-1:0]            prod_r;
  prod_tag_t                            prod_tag;
  logic                                 pair_load;
  logic        [ FACC_W-1:0]            part_low_r;
  logic        [ FACC_W-1:0]            part_high_r;
  logic        [ FACC_W-2:0]            csa_major;
  logic        [ FACC_W-1:0]            pair_sum;
  logic        [ FACC_W-1:0]            pair_carry;
  logic        [   SEGS-1:0][SEG_W-1:0] seg_sum_r;
  logic        [   SEGS-1:0]            seg_gen_r;
  logic        [   SEGS-1:0]            seg_prop_r;
  entry_tag_t  [   CHUNKS:0]            chunk_tag_r;
  logic                                 chunk_in;
  logic                                 chunk_mid;
  logic        [CHUNK_W-1:0]            chunk_add;
  logic                                 chunk_out_r;
  logic signed [ FACC_W-1:0]            a_r;
  entry_tag_t                           a_tag;

  always_ff @(posedge i_clk) begin
    prod_r <= i_mul_p;
  end

  assign prod_tag = mul_pipe_r[PRODUCT_DELAY-1];
  assign pair_load = prod_tag.valid && prod_tag.part == PART_SUMS;
  assign csa_major = (part_low_r[FACC_W-2:0] & part_high_r[FACC_W-2:0])
                   | (part_low_r[FACC_W-2:0] & ~prod_r[FACC_W-2:0])
                   | (part_high_r[FACC_W-2:0] & ~prod_r[FACC_W-2:0]);
  assign pair_sum = part_low_r ^ part_high_r ^ ~prod_r;
  assign pair_carry = {csa_major, 1'b1};

  always_ff @(posedge i_clk) begin
    if (prod_tag.valid && prod_tag.part == PART_LOW) begin
      part_low_r <= prod_r;
    end
    if (prod_tag.valid && prod_tag.part == PART_HIGH) begin
      part_high_r <= prod_r << S_LOW_W;
    end
    if (pair_load) begin
      for (int k = 0; k < SEGS; k++) begin
        {seg_gen_r[k], seg_sum_r[k]} <= {1'b0, pair_sum[k*SEG_W+:SEG_W]}
            + {1'b0, pair_carry[k*SEG_W+:SEG_W]};
        seg_prop_r[k] <= &(pair_sum[k*SEG_W+:SEG_W] ^ pair_carry[k*SEG_W+:SEG_W]);
      end
    end else begin
      seg_sum_r  <= seg_sum_r >> CHUNK_W;
      seg_gen_r  <= seg_gen_r >> 2;
      seg_prop_r <= seg_prop_r >> 2;
    end
  end

  assign chunk_in  = chunk_out_r && !chunk_tag_r[0].valid;
  assign chunk_mid = seg_gen_r[0] || (seg_prop_r[0] && chunk_in);
  assign chunk_add = {seg_sum_r[1] + SEG_W'(chunk_mid), seg_sum_r[0] + SEG_W'(chunk_in)};

  always_ff @(posedge i_clk) begin
    chunk_out_r <= seg_gen_r[1] || (seg_prop_r[1] && chunk_mid);
    a_r         <= {chunk_add, a_r[FACC_W-1:CHUNK_W]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !run_nxt) begin
      chunk_tag_r <= '0;
    end else begin
      chunk_tag_r[0].valid <= prod_tag.valid && prod_tag.part == PART_SUMS;
      chunk_tag_r[0].form  <= prod_tag.form;
      chunk_tag_r[0].diag  <= prod_tag.diag;
      chunk_tag_r[0].entry <= prod_tag.entry;
      for (int k = 1; k <= CHUNKS; k++) begin
        chunk_tag_r[k] <= chunk_tag_r[k-1];
      end
    end
  end

  assign a_tag = chunk_tag_r[CHUNKS];

  // ==========================================================================
  // Step 1: largest diagonal, exponent and load
  // ==========================================================================
  logic signed [   FACC_W-1:0] max_r;
  logic signed [   FACC_W-1:0] candidate_r;
  logic                        cmp_valid_r;
  logic                        high_greater_r;
  logic                        high_equal_r;
  logic                        low_greater_r;
  logic        [ BITLEN_W-1:0] max_length;
  logic        [HALF_SH_W-1:0] half_nxt;
  logic        [HALF_SH_W-1:0] half_r;
  logic signed [   FEXP_W-1:0] e_r;
  logic        [   WORK_W-1:0] max_am_r;
  logic        [   WORK_W-1:0] load_r;

  // Compare split at bit 36, select in the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !run_nxt) begin
      cmp_valid_r <= 1'b0;
    end else begin
      cmp_valid_r <= a_tag.valid && !a_tag.form;
    end
    candidate_r    <= a_r;
    high_greater_r <= $signed(a_r[FACC_W-1:HALF_W]) > $signed(max_r[FACC_W-1:HALF_W]);
    high_equal_r   <= a_r[FACC_W-1:HALF_W] == max_r[FACC_W-1:HALF_W];
    low_greater_r  <= a_r[HALF_W-1:0] > max_r[HALF_W-1:0];
  end

  assign max_length = bit_length(max_r);
  assign half_nxt   = (max_length == '0) ? HALF_SH_W'(LEFT_MAX / 2)
                    : HALF_SH_W'((max_length - BITLEN_W'(E_TARGET - LEFT_MAX)) >> 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      max_r    <= '0;
      half_r   <= '0;
      e_r      <= '0;
      max_am_r <= '0;
      load_r   <= '0;
    end else begin
      if (i_start) begin
        max_r <= '0;
      end else if (cmp_valid_r && (high_greater_r || (high_equal_r && low_greater_r))) begin
        max_r <= candidate_r;
      end
      if (seq_r.busy && int'(seq_r.cycle) == MAX_READY) begin
        half_r <= half_nxt;
        e_r    <= FEXP_W'({half_nxt, 1'b0}) - FEXP_W'(LEFT_MAX);
      end
      if (seq_r.busy && int'(seq_r.cycle) == EXP_READY) begin
        max_am_r <= scale(max_r, half_r);
      end
      if (seq_r.busy && int'(seq_r.cycle) == LOAD_READY - 1) begin
        load_r <= max_am_r >> i_load_shift;
      end
    end
  end

  // ==========================================================================
  // Step 2: scale
  // ==========================================================================
  logic       [WORK_W-1:0] am_r;
  write_tag_t              am_tag_r;

  always_ff @(posedge i_clk) begin
    am_r <= scale(a_r, half_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !run_nxt) begin
      am_tag_r <= '0;
    end else begin
      am_tag_r.valid <= a_tag.valid && a_tag.form;
      am_tag_r.diag  <= a_tag.diag;
      am_tag_r.entry <= a_tag.entry;
    end
  end

  // ==========================================================================
  // Mean divider
  // ==========================================================================
  logic               div_load;
  logic               div_iterate;
  logic               div_emit;
  logic [    N_W-1:0] div_rem_r;
  logic [   MU_W-1:0] div_dividend_r;
  logic [   MU_W-1:0] div_quotient_r;
  logic [DIV_X_W-1:0] div_x;
  logic [  DIV_X_W:0] div_diff_1;
  logic [  DIV_X_W:0] div_diff_2;
  logic [  DIV_X_W:0] div_diff_3;
  logic [        1:0] div_digit;
  logic [DIV_X_W-1:0] div_rem_nxt;
  logic [  SUM_W-1:0] div_sum;
  logic               mu_pend_r;
  logic [   MU_W-1:0] mu_data_r;
  logic [ BAND_W-1:0] mu_band_r;

  assign div_load    = seq_r.div_run && seq_r.div_step == '0 && int'(seq_r.div_band) != DET_BANDS;
  assign div_iterate = seq_r.div_run && seq_r.div_step != '0;
  assign div_emit    = seq_r.div_run && seq_r.div_step == '0 && seq_r.div_band != '0;
  assign div_sum     = sum_read[seq_r.div_band[BAND_W-1:0]];

  // Restoring radix-4 step against n, 2n and 3n
  always_comb begin
    div_x       = {div_rem_r, div_dividend_r[MU_W-1-:2]};
    div_diff_1  = {1'b0, div_x} - {1'b0, DIV_X_W'(n_r[N_W-1:0])};
    div_diff_2  = {1'b0, div_x} - {1'b0, DIV_X_W'({n_r[N_W-1:0], 1'b0})};
    div_diff_3  = {1'b0, div_x} - {1'b0, n_triple_r};
    div_digit   = 2'd0;
    div_rem_nxt = div_x;
    if (!div_diff_3[DIV_X_W]) begin
      div_digit   = 2'd3;
      div_rem_nxt = div_diff_3[DIV_X_W-1:0];
    end else if (!div_diff_2[DIV_X_W]) begin
      div_digit   = 2'd2;
      div_rem_nxt = div_diff_2[DIV_X_W-1:0];
    end else if (!div_diff_1[DIV_X_W]) begin
      div_digit   = 2'd1;
      div_rem_nxt = div_diff_1[DIV_X_W-1:0];
    end
  end

  // The quotient has MU_W bits because s_j < 2^16 n, so the remainder
  // starts from s_j >> 16
  always_ff @(posedge i_clk) begin
    if (div_load) begin
      div_rem_r      <= div_sum[SUM_W-1:MU_FRAC];
      div_dividend_r <= {div_sum[MU_FRAC-1:0], MU_FRAC'(0)};
      div_quotient_r <= '0;
    end else if (div_iterate) begin
      div_rem_r      <= div_rem_nxt[N_W-1:0];
      div_dividend_r <= div_dividend_r << 2;
      div_quotient_r <= {div_quotient_r[MU_W-3:0], div_digit};
    end
  end

  // ==========================================================================
  // Step 2: diagonal load, added in two halves
  // ==========================================================================
  localparam int LOAD_HIGH_W = WORK_W - LOAD_LOW_W;

  logic       [     WORK_W-1:0] addend;
  logic       [   LOAD_LOW_W:0] load_low_add;
  logic       [ LOAD_LOW_W-1:0] load_low_r;
  logic                         load_carry_r;
  logic       [LOAD_HIGH_W-1:0] load_am_high_r;
  logic       [LOAD_HIGH_W-1:0] load_add_high_r;
  logic       [  LOAD_HIGH_W:0] load_high_add;
  write_tag_t                   load_tag_r;

  assign addend       = am_tag_r.diag ? load_r : '0;
  assign load_low_add = {1'b0, am_r[LOAD_LOW_W-1:0]} + {1'b0, addend[LOAD_LOW_W-1:0]};

  always_ff @(posedge i_clk) begin
    load_low_r      <= load_low_add[LOAD_LOW_W-1:0];
    load_carry_r    <= load_low_add[LOAD_LOW_W];
    load_am_high_r  <= am_r[WORK_W-1:LOAD_LOW_W];
    load_add_high_r <= addend[WORK_W-1:LOAD_LOW_W];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !run_nxt) begin
      load_tag_r <= '0;
    end else begin
      load_tag_r <= am_tag_r;
    end
  end

  assign load_high_add = {1'b0, load_am_high_r} + {1'b0, load_add_high_r}
                       + (LOAD_HIGH_W + 1)'(load_carry_r);

  // ==========================================================================
  // Work RAM writes
  // ==========================================================================
  // A mean waits for a cycle without an Am write. Am writes come every
  // PARTS cycles, so it waits one cycle at most.
  logic               am_write;
  logic               ram_req_r;
  logic [WORK_AW-1:0] ram_addr_r;
  logic [ WORK_W-1:0] ram_wdata_r;

  assign am_write = load_tag_r.valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !run_nxt) begin
      mu_pend_r   <= 1'b0;
      mu_data_r   <= '0;
      mu_band_r   <= '0;
      ram_req_r   <= 1'b0;
      ram_addr_r  <= '0;
      ram_wdata_r <= '0;
    end else begin
      if (div_emit) begin
        mu_pend_r <= 1'b1;
        mu_data_r <= div_quotient_r;
        mu_band_r <= BAND_W'(seq_r.div_band - 1'b1);
      end else if (mu_pend_r && !am_write) begin
        mu_pend_r <= 1'b0;
      end
      ram_req_r <= am_write || mu_pend_r;
      if (am_write) begin
        ram_addr_r  <= load_tag_r.entry;
        ram_wdata_r <= {load_high_add[LOAD_HIGH_W-1:0], load_low_r};
      end else if (mu_pend_r) begin
        ram_addr_r  <= WORK_AW'(2 * T) + WORK_AW'(mu_band_r);
        ram_wdata_r <= mu_data_r;
      end else begin
        ram_addr_r  <= '0;
        ram_wdata_r <= '0;
      end
    end
  end

  assign o_ram_req   = ram_req_r;
  assign o_ram_we    = ram_req_r;
  assign o_ram_addr  = ram_addr_r;
  assign o_ram_wdata = ram_wdata_r;

  // ==========================================================================
  // Outputs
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

  assign o_done        = done_r;
  assign o_low_count   = low_count_r;
  assign o_pass_bad    = pass_bad_r;
  assign o_n           = n_r;
  assign o_e           = e_r;
  assign o_mask        = mask_r;

  assign o_win_rd      = win_rd_r;
  assign o_win_addr    = win_addr_r;

  // Row cache unused
  assign o_cache_we    = 1'b0;
  assign o_cache_widx  = '0;
  assign o_cache_wdata = '0;
  assign o_cache_ridx  = '0;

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
  if (DET_BANDS % STAT_LANES != 0 || DET_BANDS < 8 || DET_BANDS > MAX_DET_BANDS) begin : g_bad_bands
    $error("DET_BANDS %0d out of range", DET_BANDS);
  end
  if (SUM_W - MU_FRAC != N_W || MU_W != 2 * MU_FRAC || S_HIGH_W >= FMUL_W
      || FACC_W % CHUNK_W != 0 || CHUNK_W != 2 * SEG_W || CHUNKS > PARTS) begin : g_bad_formats
    $error("window and mean formats do not fit the datapath");
  end

`ifndef SYNTHESIS
  // Pass age and work RAM writes, counted apart from the sequencer
  logic        [ CYCLE_W:0] check_age_r;
  logic                     check_live_r;
  logic        [ WORK_AW:0] check_writes_r;
  logic                     check_range_r;

  logic signed [WIDE_W-1:0] check_wide;
  logic                     check_am_fits;
  logic        [CHUNKS-1:0] check_chunks;

  always_comb begin
    check_wide    = {a_r, LEFT_MAX'(0)};
    check_wide    = check_wide >>> {half_r, 1'b0};
    check_am_fits = check_wide[WIDE_W-1:WORK_W-1] == '0 || check_wide[WIDE_W-1:WORK_W-1] == '1;
    for (int k = 0; k < CHUNKS; k++) begin
      check_chunks[k] = chunk_tag_r[k].valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_age_r    <= '0;
      check_live_r   <= 1'b0;
      check_writes_r <= '0;
      check_range_r  <= 1'b0;
    end else begin
      if (check_live_r) begin
        check_age_r <= check_age_r + 1'b1;
      end
      if (o_ram_req) begin
        check_writes_r <= check_writes_r + 1'b1;
      end
      if (a_tag.valid && a_tag.form && !check_am_fits) begin
        check_range_r <= 1'b1;
      end
      if (am_tag_r.valid && am_tag_r.diag && am_r[WORK_W-1]) begin
        check_range_r <= 1'b1;
      end
      if (load_tag_r.valid && load_tag_r.diag && load_high_add[LOAD_HIGH_W:LOAD_HIGH_W-1] != '0)
      begin
        check_range_r <= 1'b1;
      end
      if (div_iterate && div_rem_nxt[DIV_X_W-1:N_W] != '0) begin
        check_range_r <= 1'b1;
      end
      if (div_load && div_sum[SUM_W-1:MU_FRAC] >= n_r[N_W-1:0]) begin
        check_range_r <= 1'b1;
      end
      if (i_abort || o_low_count || o_done) begin
        check_live_r <= 1'b0;
      end
      if (i_start) begin
        check_age_r    <= 1;
        check_live_r   <= 1'b1;
        check_writes_r <= '0;
        check_range_r  <= 1'b0;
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

  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !seq_r.busy |-> !o_ram_req && !o_ram_we && o_ram_addr == '0 && o_ram_wdata == '0
                    && o_mul_a == '0 && o_mul_b == '0 && !o_win_rd && o_win_addr == '0);

  a_write_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ram_req |-> o_ram_we);

  a_every_word_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> int'(check_writes_r) == T + DET_BANDS);

  a_am_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_done && !o_pass_bad) |-> !check_range_r);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sample_now |-> i_win_count <= 32'(COUNT_MAX));

  a_one_chunk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(check_chunks));

  a_mean_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_emit |-> !mu_pend_r);
`endif

endmodule
