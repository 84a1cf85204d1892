// ============================================================================
// ino_factor_inv_prod.sv : inversion product sums, Qm banks and Wq
// ============================================================================

module ino_factor_inv_prod
  import ino_pkg::*;
  import ino_factor_pkg::*;
#(
    parameter  int DET_BANDS = 64,
    localparam int WORK_AW   = $clog2(work_words(DET_BANDS)),
    localparam int EXP_W     = G_W
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_start,
    input  logic                                            i_flush,
    // shared multiplier
    input  inv_mul_token_t                                  i_tok,
    input  logic signed    [      FPROD_W-1:0]              i_mul_p,
    // row context
    input  logic                                            i_row_start,
    input  logic                                            i_row_odd,
    input  logic           [        EXP_W-1:0]              i_row_shift,
    input  logic           [      WORK_AW-1:0]              i_row_wbase,
    // column exponents
    input  logic           [MAX_DET_BANDS-1:0][    G_W-1:0] i_g,
    input  logic signed    [          G_W-1:0]              i_gmin,
    // Qm banks
    output logic           [              3:0]              o_bank_valid,
    output inv_qm_t        [              3:0]              o_bank,
    input  logic           [              3:0]              i_bank_take,
    // held Wq
    output logic           [              1:0]              o_hold_valid,
    output logic           [              1:0][ WORK_W-1:0] o_hold_value,
    output logic           [              1:0][WORK_AW-1:0] o_hold_addr,
    input  logic           [              1:0]              i_hold_take,
    // range check and largest value
    output logic                                            o_fail,
    input  logic                                            i_diag_valid,
    input  logic           [         WORK_W:0]              i_diag_scaled,
    output logic           [       WORK_W-1:0]              o_max
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int SEG_W = 12;
  localparam int SEGS = FACC_W / SEG_W;

  // Qm = Qv >> (g + 11) is taken as (Qv << PAD) >> (g + 2^(G_W-1)), so the
  // shift is never negative for any g the port can carry
  localparam int PAD_W = (1 << (G_W - 1)) - NM_BIAS;
  localparam int QEXT_W = FACC_W + PAD_W;

  // Pipeline stages, counted from the RAM slot. Products of the sum go
  // through the accumulator, two resolve stages, coarse and fine shift.
  // Products Qm x R go through the hold, magnitude and largest-value stages.
  localparam int ST_DATA = EDAC_RD_LAT;
  localparam int ST_MUL = ST_DATA + 1;
  localparam int ST_SUM0 = ST_MUL + FMUL_LAT + 1;
  localparam int ST_SUM1 = ST_SUM0 + 1;
  localparam int ST_SUM2 = ST_SUM1 + 1;
  localparam int ST_COARSE = ST_SUM2 + 1;
  localparam int ST_FINE = ST_COARSE + 1;
  localparam int ST_HOLD = ST_SUM0;
  localparam int ST_MAG = ST_HOLD + 1;
  localparam int ST_MAX = ST_MAG + 1;

  // ==========================================================================
  // Row context
  // ==========================================================================
  // One per row parity, so the tail of a row can still use its own shift
  // and Wq base while the next row loads
  logic [1:0][  EXP_W-1:0] ctx_shift_r;
  logic [1:0][WORK_AW-1:0] ctx_wbase_r;

  always_ff @(posedge i_clk) begin
    if (i_row_start) begin
      ctx_shift_r[i_row_odd] <= i_row_shift;
      ctx_wbase_r[i_row_odd] <= i_row_wbase;
    end
  end

  // ==========================================================================
  // Multiplier tokens
  // ==========================================================================
  inv_mul_token_t mtok_r[ST_MUL:ST_FINE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = ST_MUL; s <= ST_FINE; s++) begin
        mtok_r[s] <= '0;
      end
    end else if (i_flush) begin
      for (int s = ST_MUL; s <= ST_FINE; s++) begin
        mtok_r[s] <= '0;
      end
    end else begin
      mtok_r[ST_MUL] <= i_tok;
      for (int s = ST_MUL + 1; s <= ST_FINE; s++) begin
        mtok_r[s] <= mtok_r[s-1];
      end
    end
  end

  // ==========================================================================
  // Product and exact sum
  // ==========================================================================
  // Carry-save accumulation, one full adder deep per cycle. Qv is minus the
  // sum, so every product is added as ~p, and its +1 enters at the free
  // carry LSB.
  logic signed [FPROD_W-1:0]            product_r;
  logic        [ FACC_W-1:0]            term;
  logic        [ FACC_W-1:0]            base_sum;
  logic        [ FACC_W-1:0]            base_carry;
  logic        [ FACC_W-2:0]            majority;
  logic        [ FACC_W-1:0]            sum_r;
  logic        [ FACC_W-1:0]            carry_r;
  logic        [   SEGS-1:0][SEG_W-1:0] seg_sum_r;
  logic        [   SEGS-1:0]            seg_gen_r;
  logic        [   SEGS-1:0]            seg_prop_r;
  logic                                 seg_carry;
  logic        [ FACC_W-1:0]            qv_resolved;
  logic        [ FACC_W-1:0]            qv_r;

  assign term = ~FACC_W'(product_r);
  assign base_sum = mtok_r[ST_SUM0].first ? '0 : sum_r;
  assign base_carry = mtok_r[ST_SUM0].first ? '0 : carry_r;
  assign majority   = (FACC_W - 1)'((base_sum & base_carry) | (base_sum & term)
      | (base_carry & term));

  always_ff @(posedge i_clk) begin
    product_r <= i_mul_p;
    if (mtok_r[ST_SUM0].prod) begin
      sum_r   <= base_sum ^ base_carry ^ term;
      carry_r <= {majority, 1'b1};
    end
  end

  // Two-stage carry resolve of a finished sum. Every segment is added on its
  // own first, and the carry passes up the segments in the next cycle.
  always_ff @(posedge i_clk) begin
    if (mtok_r[ST_SUM1].prod && mtok_r[ST_SUM1].last) begin
      for (int k = 0; k < SEGS; k++) begin
        {seg_gen_r[k], seg_sum_r[k]} <= {1'b0, sum_r[k*SEG_W+:SEG_W]}
            + {1'b0, carry_r[k*SEG_W+:SEG_W]};
        seg_prop_r[k] <= &(sum_r[k*SEG_W+:SEG_W] ^ carry_r[k*SEG_W+:SEG_W]);
      end
    end
  end

  always_comb begin
    seg_carry = 1'b0;
    for (int k = 0; k < SEGS; k++) begin
      qv_resolved[k*SEG_W+:SEG_W] = seg_sum_r[k] + SEG_W'(seg_carry);
      seg_carry = seg_gen_r[k] || (seg_prop_r[k] && seg_carry);
    end
  end

  always_ff @(posedge i_clk) begin
    if (mtok_r[ST_SUM2].prod && mtok_r[ST_SUM2].last) begin
      qv_r <= qv_resolved;
    end
  end

  // ==========================================================================
  // Qm = Qv >> (g_i + 11), coarse then fine
  // ==========================================================================
  logic        [ EXP_W-1:0] coarse_shift;
  logic        [       2:0] fine_shift;
  logic signed [QEXT_W-1:0] qv_ext;
  logic signed [QEXT_W-1:0] coarse_r;
  logic signed [QEXT_W-1:0] fine;
  logic                     fine_over;
  logic        [       3:0] bank_valid_r;
  inv_qm_t     [       3:0] bank_r;
  logic        [       3:0] bank_set;

  always_comb begin
    coarse_shift = {ctx_shift_r[mtok_r[ST_COARSE].row_odd][EXP_W-1:3], 3'b000};
    fine_shift   = ctx_shift_r[mtok_r[ST_FINE].row_odd][2:0];
    qv_ext       = {qv_r, PAD_W'(0)};
    fine         = coarse_r >>> fine_shift;
    fine_over    = !fits_signed(FIT_MAX_W'(fine), QEXT_W, FMUL_W);
  end

  always_ff @(posedge i_clk) begin
    if (mtok_r[ST_COARSE].prod && mtok_r[ST_COARSE].last) begin
      coarse_r <= qv_ext >>> coarse_shift;
    end
  end

  always_comb begin
    bank_set = '0;
    if (mtok_r[ST_FINE].prod && mtok_r[ST_FINE].last) begin
      bank_set[{mtok_r[ST_FINE].pair, mtok_r[ST_FINE].entry}] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_valid_r <= '0;
    end else if (i_flush || i_start) begin
      bank_valid_r <= '0;
    end else begin
      bank_valid_r <= (bank_valid_r & ~i_bank_take) | bank_set;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 4; b++) begin
      if (bank_set[b]) begin
        bank_r[b].qm      <= fine[FMUL_W-1:0];
        bank_r[b].over    <= fine_over;
        bank_r[b].row_odd <= mtok_r[ST_FINE].row_odd;
        bank_r[b].col     <= mtok_r[ST_FINE].col;
      end
    end
  end

  assign o_bank_valid = bank_valid_r;
  assign o_bank       = bank_r;

  // ==========================================================================
  // Wq = (Qm x R_i) >> 34, range check and hold for the next hole pair
  // ==========================================================================
  logic [WORK_W-1:0]              wq;
  logic                           range_bad;
  logic                           range_bad_r;
  logic [WORK_W-1:0]              cand_r;
  logic [ EXP_W-1:0]              col_shift_r;
  logic [       1:0]              hold_set;
  logic [       1:0]              hold_valid_r;
  logic [       1:0][ WORK_W-1:0] hold_value_r;
  logic [       1:0][WORK_AW-1:0] hold_addr_r;

  always_comb begin
    wq = product_r[PROD_SHIFT+:WORK_W];
    range_bad = mtok_r[ST_HOLD].over ||
        !fits_signed(FIT_MAX_W'(product_r), FPROD_W, PROD_SHIFT + WORK_W);
    hold_set = '0;
    if (mtok_r[ST_HOLD].scale) begin
      hold_set[mtok_r[ST_HOLD].entry] = 1'b1;
    end
    o_fail = mtok_r[ST_MAG].scale && range_bad_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= '0;
    end else if (i_flush || i_start) begin
      hold_valid_r <= '0;
    end else begin
      hold_valid_r <= (hold_valid_r & ~i_hold_take) | hold_set;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < 2; h++) begin
      if (hold_set[h]) begin
        hold_value_r[h] <= wq;
        hold_addr_r[h]  <= ctx_wbase_r[mtok_r[ST_HOLD].row_odd] + WORK_AW'(mtok_r[ST_HOLD].col);
      end
    end
    if (mtok_r[ST_HOLD].scale) begin
      range_bad_r <= range_bad;
      cand_r      <= wq;
      col_shift_r <= EXP_W'(i_g[mtok_r[ST_HOLD].col]) - EXP_W'(i_gmin);
    end
  end

  assign o_hold_valid = hold_valid_r;
  assign o_hold_value = hold_value_r;
  assign o_hold_addr  = hold_addr_r;

  // ==========================================================================
  // Largest ceil(|Wq_ij| / 2^(g_j - gmin))
  // ==========================================================================
  // Every value is kept as a floor and a round-up bit. Compared as one
  // number, the larger pair always has the larger sum, so the increment
  // waits until after the last compare. A negative Wq gives ~(Wq >>> k) + 1.
  logic signed [WORK_W-1:0] col_floor;
  logic                     col_round;
  logic        [  WORK_W:0] mag_r;
  logic        [  WORK_W:0] off_max_r;
  logic        [  WORK_W:0] diag_max_r;
  logic        [  WORK_W:0] max_r;

  always_comb begin
    col_floor = $signed(cand_r) >>> col_shift_r;
    col_round = cand_r[WORK_W-1] || |(cand_r & ~({WORK_W{1'b1}} << col_shift_r));
    if (cand_r[WORK_W-1]) begin
      col_floor = ~col_floor;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mtok_r[ST_MAG].scale) begin
      mag_r <= {col_floor, col_round};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      off_max_r  <= '0;
      diag_max_r <= '0;
      max_r      <= '0;
    end else if (i_start) begin
      off_max_r  <= '0;
      diag_max_r <= '0;
      max_r      <= '0;
    end else begin
      if (mtok_r[ST_MAX].scale && mag_r > off_max_r) begin
        off_max_r <= mag_r;
      end
      if (i_diag_valid && i_diag_scaled > diag_max_r) begin
        diag_max_r <= i_diag_scaled;
      end
      max_r <= (off_max_r > diag_max_r) ? off_max_r : diag_max_r;
    end
  end

  assign o_max = max_r[WORK_W:1] + WORK_W'(max_r[0]);

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // Qm of a group's last read is in the bank when the next hole pair reads it
  if (ST_FINE - 1 > INV_GROUP_MIN + 1 || ST_HOLD + 1 > INV_GROUP_MIN) begin : g_holes_close
    $error("ino_factor_inv_prod: hole pairs closer than the pipeline");
  end

  if (QEXT_W > FIT_MAX_W || FPROD_W > FIT_MAX_W) begin : g_fit_wide
    $error("ino_factor_inv_prod: Qm or the product wider than fits_signed takes");
  end

  if (FACC_W % SEG_W != 0) begin : g_segments_bad
    $error("ino_factor_inv_prod: the sum does not split into whole segments");
  end

`ifndef SYNTHESIS
  a_bank_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (bank_set & (bank_valid_r | i_bank_take)) == '0);

  a_hold_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (hold_set & (hold_valid_r | i_hold_take)) == '0);
`endif

endmodule
