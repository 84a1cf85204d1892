// ============================================================================
// ino_mul.sv : two-stage pipelined multiplier, split wide operand
// ============================================================================

module ino_mul #(
    parameter int A_W    = 25,
    parameter int B_W    = 25,
    parameter int SIGNED = 1
) (
    input  logic               i_clk,
    input  logic [    A_W-1:0] i_a,
    input  logic [    B_W-1:0] i_b,
    output logic [A_W+B_W-1:0] o_p
);

  // ==========================================================================
  // Operands
  // ==========================================================================
  // The wider operand is split. Its low half is unsigned and its high half
  // carries the sign, so both partial products are signed and one extra
  // zero or sign bit per operand covers the unsigned case.
  localparam int P_W = A_W + B_W;
  localparam int WIDE_W = (B_W >= A_W) ? B_W : A_W;
  localparam int NARROW_W = (B_W >= A_W) ? A_W : B_W;
  localparam int LOW_W = WIDE_W / 2;
  localparam int HIGH_W = WIDE_W - LOW_W;
  localparam int LOW_P_W = NARROW_W + LOW_W + 2;

  localparam int SUM_W = P_W - LOW_W;
  localparam int GROUP_W = 16;
  localparam int GROUPS = (SUM_W + GROUP_W - 1) / GROUP_W;

  logic        [  WIDE_W-1:0] wide;
  logic        [NARROW_W-1:0] narrow;
  logic signed [  NARROW_W:0] narrow_ext;
  logic signed [     LOW_W:0] low_ext;
  logic signed [    HIGH_W:0] high_ext;

  if (B_W >= A_W) begin : g_split_b
    assign wide   = i_b;
    assign narrow = i_a;
  end else begin : g_split_a
    assign wide   = i_a;
    assign narrow = i_b;
  end

  assign narrow_ext = {(SIGNED != 0) && narrow[NARROW_W-1], narrow};
  assign low_ext    = {1'b0, wide[LOW_W-1:0]};
  assign high_ext   = {(SIGNED != 0) && wide[WIDE_W-1], wide[WIDE_W-1:LOW_W]};

  // ==========================================================================
  // Stage 1: partial products
  // ==========================================================================
  // Only the bits below P_W of the high partial product are kept
  logic signed [LOW_P_W-1:0] low_product_r;
  logic        [  SUM_W-1:0] high_product_r;

  always_ff @(posedge i_clk) begin
    low_product_r  <= narrow_ext * low_ext;
    high_product_r <= SUM_W'(narrow_ext * high_ext);
  end

  // ==========================================================================
  // Stage 2: sum
  // ==========================================================================
  // The bottom LOW_W bits come from the low partial product as they are.
  // The rest is a carry-select add: every GROUP_W-bit group is summed for
  // both carries and picked by the carry out of the group below.
  logic [ SUM_W-1:0] addend_high;
  logic [ SUM_W-1:0] addend_low;
  logic [ SUM_W-1:0] upper_sum;
  logic [GROUPS-1:0] carry;
  logic [   P_W-1:0] product_r;

  assign addend_high = high_product_r;
  assign addend_low  = SUM_W'($signed(low_product_r[LOW_P_W-1:LOW_W]));
  assign carry[0]    = 1'b0;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int LSB = g * GROUP_W;
    localparam int WIDTH = (g == GROUPS - 1) ? SUM_W - LSB : GROUP_W;

    logic [WIDTH-1:0] sum0;
    logic [WIDTH-1:0] sum1;

    if (g < GROUPS - 1) begin : g_carry
      logic carry0;
      logic carry1;

      assign {carry0, sum0} = addend_high[LSB+:WIDTH] + addend_low[LSB+:WIDTH];
      assign {carry1, sum1} = addend_high[LSB+:WIDTH] + addend_low[LSB+:WIDTH] + 1'b1;
      assign carry[g+1]     = carry[g] ? carry1 : carry0;
    end else begin : g_last
      assign sum0 = addend_high[LSB+:WIDTH] + addend_low[LSB+:WIDTH];
      assign sum1 = addend_high[LSB+:WIDTH] + addend_low[LSB+:WIDTH] + 1'b1;
    end

    assign upper_sum[LSB+:WIDTH] = carry[g] ? sum1 : sum0;
  end

  always_ff @(posedge i_clk) begin
    product_r <= {upper_sum, low_product_r[LOW_W-1:0]};
  end

  assign o_p = product_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (A_W >= 2 && B_W >= 2 && SIGNED inside {0, 1})
    else $fatal(1, "ino_mul: bad parameters");
  end
`endif

endmodule
