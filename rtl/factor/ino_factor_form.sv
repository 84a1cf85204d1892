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
  localparam int BAND_W = $clog2(DET_BANDS);
  localparam int BAND_CNT_W = $clog2(DET_BANDS + 1);
  localparam int LANE_W = $clog2(STAT_LANES);

  // Window formats
  localparam int COUNT_MAX = MAX_BLOCK_LINES * MAX_PIXELS * MAX_WINDOW_BLOCKS;
  localparam int N_W = $clog2(COUNT_MAX + 1);
  localparam int SUM_W = N_W + X_W;
  localparam int S_LOW_W = SUM_W;
  localparam int S_HIGH_W = WIN_W - S_LOW_W;
  localparam int DIV_X_W = N_W + 2;

  // Datapath depth, taken by the schedule
  localparam int CHUNK_W = 24;
  localparam int PRODUCT_DELAY = FMUL_LAT + 2;

  // ==========================================================================
  // Types
  // ==========================================================================
  // Multiplier operation, followed to its product
  typedef struct packed {
    logic                   valid;
    logic                   form;
    logic                   diag;
    logic [FORM_PART_W-1:0] part;
    logic [WORK_AW-1:0]     entry;
  } prod_tag_t;

  // ==========================================================================
  // Schedule and window checks
  // ==========================================================================
  logic                         run_nxt;
  logic                         pass_bad;
  logic [                 31:0] n;
  logic [          DIV_X_W-1:0] n_triple;
  logic [MAX_WINDOW_BLOCKS-1:0] mask;
  logic                         op_valid;
  logic                         op_sums;
  logic                         op_form;
  logic                         op_diag;
  logic [      FORM_PART_W-1:0] op_part;
  logic [           LANE_W-1:0] op_lane;
  logic [           BAND_W-1:0] op_row;
  logic [           BAND_W-1:0] op_col;
  logic [          WORK_AW-1:0] op_entry;
  logic                         set_exp;
  logic                         set_max;
  logic                         set_load;
  logic                         div_load;
  logic                         div_iterate;
  logic                         div_emit;
  logic [       BAND_CNT_W-1:0] div_band;

  ino_factor_form_ctl #(
      .DET_BANDS    (DET_BANDS),
      .COUNT_MAX    (COUNT_MAX),
      .CHUNK_W      (CHUNK_W),
      .PRODUCT_DELAY(PRODUCT_DELAY)
  ) u_ctl (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i_start),
      .i_abort      (i_abort),
      .o_run        (run_nxt),
      .o_done       (o_done),
      .o_low_count  (o_low_count),
      .i_min_count  (i_min_count),
      .o_win_rd     (o_win_rd),
      .o_win_addr   (o_win_addr),
      .i_win_valid  (i_win_valid),
      .i_win_err    (i_win_err),
      .i_win_count  (i_win_count),
      .i_win_mask   (i_win_mask),
      .o_pass_bad   (pass_bad),
      .o_n          (n),
      .o_n_triple   (n_triple),
      .o_mask       (mask),
      .o_op_valid   (op_valid),
      .o_op_sums    (op_sums),
      .o_op_form    (op_form),
      .o_op_diag    (op_diag),
      .o_op_part    (op_part),
      .o_op_lane    (op_lane),
      .o_op_row     (op_row),
      .o_op_col     (op_col),
      .o_op_entry   (op_entry),
      .o_set_exp    (set_exp),
      .o_set_max    (set_max),
      .o_set_load   (set_load),
      .o_div_load   (div_load),
      .o_div_iterate(div_iterate),
      .o_div_emit   (div_emit),
      .o_div_band   (div_band)
  );

  // ==========================================================================
  // Ring words and band sums
  // ==========================================================================
  logic [STAT_LANES-1:0][WIN_W-1:0] win_word_r;
  logic [ DET_BANDS-1:0][SUM_W-1:0] sum_r;

  always_ff @(posedge i_clk) begin
    if (i_win_valid) begin
      win_word_r <= i_win_data;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < DET_BANDS; b++) begin
      if (op_sums && int'(op_entry) == b / STAT_LANES) begin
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
    op_window = win_word_r[op_lane];
    unique case (op_part)
      FORM_PART_LOW: begin
        op_a = FMUL_W'(n);
        op_b = FMUL_W'(op_window[S_LOW_W-1:0]);
      end
      FORM_PART_HIGH: begin
        op_a = FMUL_W'(n);
        op_b = FMUL_W'(op_window[WIN_W-1:S_LOW_W]);
      end
      default: begin
        op_a = FMUL_W'(sum_read[op_row]);
        op_b = FMUL_W'(sum_read[op_col]);
      end
    endcase
    op_prod_tag.valid = op_valid;
    op_prod_tag.form  = op_form;
    op_prod_tag.diag  = op_diag;
    op_prod_tag.part  = op_part;
    op_prod_tag.entry = op_entry;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !run_nxt) begin
      mul_a_r    <= '0;
      mul_b_r    <= '0;
      mul_pipe_r <= '0;
    end else begin
      mul_a_r    <= op_valid ? op_a : '0;
      mul_b_r    <= op_valid ? op_b : '0;
      mul_pipe_r <= {mul_pipe_r[PRODUCT_DELAY-2:0], op_prod_tag};
    end
  end

  assign o_mul_a = mul_a_r;
  assign o_mul_b = mul_b_r;

  // ==========================================================================
  // A = n S - s_i s_j
  // ==========================================================================
  prod_tag_t                 prod_tag;
  logic signed [ FACC_W-1:0] a;
  logic                      a_valid;
  logic                      a_form;
  logic                      a_diag;
  logic        [WORK_AW-1:0] a_entry;

  assign prod_tag = mul_pipe_r[PRODUCT_DELAY-1];

  ino_factor_form_diff #(
      .DET_BANDS(DET_BANDS),
      .S_LOW_W  (S_LOW_W),
      .CHUNK_W  (CHUNK_W)
  ) u_diff (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_run      (run_nxt),
      .i_mul_p    (i_mul_p),
      .i_part_low (prod_tag.valid && prod_tag.part == FORM_PART_LOW),
      .i_part_high(prod_tag.valid && prod_tag.part == FORM_PART_HIGH),
      .i_part_sums(prod_tag.valid && prod_tag.part == FORM_PART_SUMS),
      .i_form     (prod_tag.form),
      .i_diag     (prod_tag.diag),
      .i_entry    (prod_tag.entry),
      .o_a        (a),
      .o_a_valid  (a_valid),
      .o_a_form   (a_form),
      .o_a_diag   (a_diag),
      .o_a_entry  (a_entry)
  );

  // ==========================================================================
  // Steps 1 and 2: exponent, load and Am
  // ==========================================================================
  logic                      am_write;
  logic        [WORK_AW-1:0] am_entry;
  logic        [ WORK_W-1:0] am_data;
  logic signed [ FEXP_W-1:0] e;

  ino_factor_form_scale #(
      .DET_BANDS(DET_BANDS)
  ) u_scale (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_start),
      .i_run       (run_nxt),
      .i_set_exp   (set_exp),
      .i_set_max   (set_max),
      .i_set_load  (set_load),
      .i_load_shift(i_load_shift),
      .i_a         (a),
      .i_a_valid   (a_valid),
      .i_a_form    (a_form),
      .i_a_diag    (a_diag),
      .i_a_entry   (a_entry),
      .o_am_valid  (am_write),
      .o_am_entry  (am_entry),
      .o_am_data   (am_data),
      .o_e         (e)
  );

  // ==========================================================================
  // Mean divider
  // ==========================================================================
  logic [ SUM_W-1:0] div_sum;
  logic [  MU_W-1:0] div_quotient;
  logic              mu_pend_r;
  logic [  MU_W-1:0] mu_data_r;
  logic [BAND_W-1:0] mu_band_r;

  assign div_sum = sum_read[div_band[BAND_W-1:0]];

  ino_factor_form_mean #(
      .N_W(N_W)
  ) u_mean (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (div_load),
      .i_iterate (div_iterate),
      .i_sum     (div_sum),
      .i_n       (n[N_W-1:0]),
      .i_n_triple(n_triple),
      .o_quotient(div_quotient)
  );

  // ==========================================================================
  // Work RAM writes
  // ==========================================================================
  // A mean waits for a cycle without an Am write. Am writes come every
  // FORM_PARTS cycles, so it waits one cycle at most.
  logic               ram_req_r;
  logic [WORK_AW-1:0] ram_addr_r;
  logic [ WORK_W-1:0] ram_wdata_r;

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
        mu_data_r <= div_quotient;
        mu_band_r <= BAND_W'(div_band - 1'b1);
      end else if (mu_pend_r && !am_write) begin
        mu_pend_r <= 1'b0;
      end
      ram_req_r <= am_write || mu_pend_r;
      if (am_write) begin
        ram_addr_r  <= am_entry;
        ram_wdata_r <= am_data;
      end else if (mu_pend_r) begin
        ram_addr_r  <= WORK_AW'(2 * T) + WORK_AW'(mu_band_r);
        ram_wdata_r <= mu_data_r;
      end else begin
        ram_addr_r  <= '0;
        ram_wdata_r <= '0;
      end
    end
  end

  assign o_ram_req     = ram_req_r;
  assign o_ram_we      = ram_req_r;
  assign o_ram_addr    = ram_addr_r;
  assign o_ram_wdata   = ram_wdata_r;

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign o_pass_bad    = pass_bad;
  assign o_n           = n;
  assign o_e           = e;
  assign o_mask        = mask;

  // Row cache unused
  assign o_cache_we    = 1'b0;
  assign o_cache_widx  = '0;
  assign o_cache_wdata = '0;
  assign o_cache_ridx  = '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (DET_BANDS % STAT_LANES != 0 || DET_BANDS < 8 || DET_BANDS > MAX_DET_BANDS) begin : g_bad_bands
    $error("DET_BANDS %0d out of range", DET_BANDS);
  end
  if (SUM_W - MU_FRAC != N_W || MU_W != 2 * MU_FRAC || S_HIGH_W >= FMUL_W) begin : g_bad_formats
    $error("window and mean formats do not fit the datapath");
  end

`ifndef SYNTHESIS
  // Work RAM writes and range faults of the pass
  logic [WORK_AW:0] check_writes_r;
  logic             check_range_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_writes_r <= '0;
      check_range_r  <= 1'b0;
    end else begin
      if (o_ram_req) begin
        check_writes_r <= check_writes_r + 1'b1;
      end
      if (u_scale.check_over || u_mean.check_over) begin
        check_range_r <= 1'b1;
      end
      if (i_start) begin
        check_writes_r <= '0;
        check_range_r  <= 1'b0;
      end
    end
  end

  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !u_ctl.seq_r.busy |-> !o_ram_req && !o_ram_we && o_ram_addr == '0 && o_ram_wdata == '0
                          && o_mul_a == '0 && o_mul_b == '0 && !o_win_rd && o_win_addr == '0);

  a_write_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ram_req |-> o_ram_we);

  a_every_word_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> int'(check_writes_r) == T + DET_BANDS);

  a_am_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_done && !o_pass_bad) |-> !check_range_r);

  a_mean_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_emit |-> !mu_pend_r);
`endif

endmodule
