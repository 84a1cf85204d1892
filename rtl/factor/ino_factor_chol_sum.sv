// ============================================================================
// ino_factor_chol_sum.sv : exact carry-save sum of one row's terms
// ============================================================================

module ino_factor_chol_sum
  import ino_factor_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_flush,
    // product and its term tag
    input  logic signed [FPROD_W-1:0] i_mul_p,
    input  logic                      i_term,
    input  logic                      i_first,
    input  logic                      i_last,
    input  logic                      i_pivot,
    // exact sum N
    output logic signed [ FACC_W-1:0] o_n,
    output logic                      o_n_valid,
    output logic                      o_n_pivot
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int SEG_W = 12;
  localparam int SEGS = FACC_W / SEG_W;

  // ==========================================================================
  // Row sum
  // ==========================================================================
  // Carry-save accumulation, one full adder deep per cycle. A subtracted
  // product is inverted and its +1 enters at the free carry LSB.
  logic        [FACC_W-1:0]            term;
  logic        [FACC_W-1:0]            base_sum;
  logic        [FACC_W-1:0]            base_carry;
  logic        [FACC_W-2:0]            majority;
  logic                                term_neg;
  logic        [FACC_W-1:0]            sum_r;
  logic        [FACC_W-1:0]            carry_r;
  logic                                resolve_go_r;
  logic                                resolve_pivot_r;
  logic        [  SEGS-1:0][SEG_W-1:0] seg_sum_r;
  logic        [  SEGS-1:0]            seg_gen_r;
  logic        [  SEGS-1:0]            seg_prop_r;
  logic                                seg_carry;
  logic        [FACC_W-1:0]            n_resolved;
  logic                                low_go_r;
  logic                                low_pivot_r;
  logic signed [FACC_W-1:0]            n_r;
  logic                                n_go_r;
  logic                                n_pivot_r;

  assign term_neg = !i_last;
  assign term = FACC_W'(i_mul_p) ^ {FACC_W{term_neg}};
  assign base_sum = i_first ? '0 : sum_r;
  assign base_carry = i_first ? '0 : carry_r;
  assign majority   = (FACC_W - 1)'((base_sum & base_carry) | (base_sum & term)
      | (base_carry & term));

  always_ff @(posedge i_clk) begin
    if (i_term) begin
      sum_r   <= base_sum ^ base_carry ^ term;
      carry_r <= {majority, term_neg};
    end
  end

  // Two-stage carry resolve. The first stage adds every segment on its own
  // and keeps its generate and propagate bits. The second passes the carry
  // up the segments and adds it in, so no adder is wider than a segment.
  always_ff @(posedge i_clk) begin
    if (resolve_go_r) begin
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
      n_resolved[k*SEG_W+:SEG_W] = seg_sum_r[k] + SEG_W'(seg_carry);
      seg_carry = seg_gen_r[k] || (seg_prop_r[k] && seg_carry);
    end
  end

  always_ff @(posedge i_clk) begin
    if (low_go_r) begin
      n_r <= n_resolved;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      resolve_go_r    <= 1'b0;
      resolve_pivot_r <= 1'b0;
      low_go_r        <= 1'b0;
      low_pivot_r     <= 1'b0;
      n_go_r          <= 1'b0;
      n_pivot_r       <= 1'b0;
    end else begin
      resolve_go_r    <= i_term && i_last;
      resolve_pivot_r <= i_pivot;
      low_go_r        <= resolve_go_r;
      low_pivot_r     <= resolve_pivot_r;
      n_go_r          <= low_go_r;
      n_pivot_r       <= low_pivot_r;
    end
  end

  assign o_n       = n_r;
  assign o_n_valid = n_go_r;
  assign o_n_pivot = n_pivot_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (FACC_W % SEG_W != 0 || FPROD_W > FACC_W) begin : g_bad_segments
    $error("segments of %0d bits do not fit the accumulator", SEG_W);
  end

`ifndef SYNTHESIS
  a_tag_with_term :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_first || i_last || i_pivot |-> i_term);
`endif

endmodule
