// ============================================================================
// ino_factor_mul.sv : pipelined signed 36 x 36 multiplier
// ============================================================================

module ino_factor_mul
  import ino_factor_pkg::*;
(
    input  logic                      i_clk,
    input  logic signed [ FMUL_W-1:0] i_a,
    input  logic signed [ FMUL_W-1:0] i_b,
    output logic signed [FPROD_W-1:0] o_p
);

  // ==========================================================================
  // Structure
  // ==========================================================================
  // Radix-4 Booth rows of the multiplicand, one per digit of i_b, reduced by
  // 3:2 compressors to a sum and a carry row, then added in carry-select
  // groups.
  //   stage 1  operand registers
  //   stage 2  Booth rows and the first CSA_SPLIT compressor levels
  //   stage 3  the remaining compressor levels
  //   stage 4  group sums for carry in 0 and 1
  //   stage 5  carry select across the groups
  localparam int STAGES = 5;
  localparam int DIGITS = FMUL_W / 2;
  localparam int ROW_W = FMUL_W + 1;  // -2a to 2a
  localparam int ROWS = DIGITS + 1;  // Booth rows, then the correction row
  localparam int CSA_SPLIT = 3;
  localparam int GROUP_W = 18;
  localparam int GROUPS = FPROD_W / GROUP_W;

  function automatic int rows_after(input int levels);
    int rows;
    rows = ROWS;
    for (int l = 0; l < levels; l++) begin
      rows = 2 * (rows / 3) + rows % 3;
    end
    return rows;
  endfunction

  function automatic int levels_to_two();
    int rows;
    int levels;
    rows   = ROWS;
    levels = 0;
    while (rows > 2) begin
      rows = 2 * (rows / 3) + rows % 3;
      levels++;
    end
    return levels;
  endfunction

  localparam int LEVELS = levels_to_two();
  localparam int SPLIT_ROWS = rows_after(CSA_SPLIT);

  // Every Booth row is stored with its sign bit inverted, which adds
  // 2^(ROW_W-1) to it. The correction row takes the sum of those offsets
  // back off, so no row needs sign extension.
  function automatic logic [FPROD_W-1:0] sign_correction();
    logic [FPROD_W-1:0] value;
    value = '0;
    for (int d = 0; d < DIGITS; d++) begin
      value = value - (FPROD_W'(1) << (ROW_W - 1 + 2 * d));
    end
    return value;
  endfunction

  localparam logic [FPROD_W-1:0] CORRECTION = sign_correction();

  typedef logic [ROWS-1:0][FPROD_W-1:0] rows_t;
  typedef logic [SPLIT_ROWS-1:0][FPROD_W-1:0] split_rows_t;

  // Compressor levels first to last - 1. Level l turns rows_after(l) rows
  // into rows_after(l + 1), and the rows left over from its groups of three
  // pass down unchanged. Rows past the count are zero.
  function automatic rows_t compress(input rows_t rows, input int first, input int last);
    rows_t current;
    rows_t next;
    int    count;
    int    triples;
    current = rows;
    for (int l = first; l < last; l++) begin
      count   = rows_after(l);
      triples = count / 3;
      next    = '0;
      for (int t = 0; t < triples; t++) begin
        next[2*t] = current[3*t] ^ current[3*t+1] ^ current[3*t+2];
        next[2*t+1] = {
          (current[3*t][FPROD_W-2:0] & current[3*t+1][FPROD_W-2:0])
          | (current[3*t][FPROD_W-2:0] & current[3*t+2][FPROD_W-2:0])
          | (current[3*t+1][FPROD_W-2:0] & current[3*t+2][FPROD_W-2:0]),
          1'b0
        };
      end
      for (int r = 3 * triples; r < count; r++) begin
        next[r-triples] = current[r];
      end
      current = next;
    end
    return current;
  endfunction

  // ==========================================================================
  // Stage 1: operand registers
  // ==========================================================================
  logic [FMUL_W-1:0] a_r;
  logic [FMUL_W-1:0] b_r;

  always_ff @(posedge i_clk) begin
    a_r <= i_a;
    b_r <= i_b;
  end

  // ==========================================================================
  // Stage 2: Booth rows and first compressor levels
  // ==========================================================================
  logic        [  FMUL_W:0]            b_ext;
  logic        [DIGITS-1:0]            digit_neg;
  logic        [DIGITS-1:0][ROW_W-1:0] digit_row;
  rows_t                               booth_rows;
  split_rows_t                         split_r;

  assign b_ext = {b_r, 1'b0};

  for (genvar d = 0; d < DIGITS; d++) begin : g_digit
    logic             one;
    logic             two;
    logic [ROW_W-1:0] multiple;

    assign one = b_ext[2*d+1] ^ b_ext[2*d];
    assign two          = (b_ext[2*d+2] & ~b_ext[2*d+1] & ~b_ext[2*d])
                          | (~b_ext[2*d+2] & b_ext[2*d+1] & b_ext[2*d]);
    assign digit_neg[d] = b_ext[2*d+2];
    assign multiple = ({ROW_W{one}} & {a_r[FMUL_W-1], a_r}) | ({ROW_W{two}} & {a_r, 1'b0});
    assign digit_row[d] = multiple ^ {ROW_W{digit_neg[d]}};

    // A negative digit takes the one's complement here and its +1 in the
    // correction row, at bit 2d
    assign booth_rows[d] = FPROD_W'({~digit_row[d][ROW_W-1], digit_row[d][ROW_W-2:0]}) << (2 * d);
  end

  always_comb begin
    booth_rows[DIGITS] = CORRECTION;
    for (int d = 0; d < DIGITS; d++) begin
      booth_rows[DIGITS][2*d] = digit_neg[d];
    end
  end

  always_ff @(posedge i_clk) begin
    split_r <= split_rows_t'(compress(booth_rows, 0, CSA_SPLIT));
  end

  // ==========================================================================
  // Stage 3: last compressor levels
  // ==========================================================================
  logic [FPROD_W-1:0] sum_row_r;
  logic [FPROD_W-1:0] carry_row_r;

  always_ff @(posedge i_clk) begin
    {carry_row_r, sum_row_r} <= (2 * FPROD_W)'(compress(rows_t'(split_r), CSA_SPLIT, LEVELS));
  end

  // ==========================================================================
  // Stages 4 and 5: carry-select add
  // ==========================================================================
  // Stage 4 adds every group for both carries in. Stage 5 passes the carry
  // up the groups through one select each and picks the group sums.
  logic [ GROUPS-1:0] carry_in;
  logic [FPROD_W-1:0] product;
  logic [FPROD_W-1:0] product_r;

  assign carry_in[0] = 1'b0;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int LSB = g * GROUP_W;

    logic [GROUP_W-1:0] addend_sum;
    logic [GROUP_W-1:0] addend_carry;
    logic [GROUP_W-1:0] sum0_r;
    logic [GROUP_W-1:0] sum1_r;

    assign addend_sum   = sum_row_r[LSB+:GROUP_W];
    assign addend_carry = carry_row_r[LSB+:GROUP_W];

    // The top group has no carry out, and the bottom one no carry in
    if (g < GROUPS - 1) begin : g_carry
      logic carry0_r;
      logic carry1_r;

      always_ff @(posedge i_clk) begin
        {carry0_r, sum0_r} <= {1'b0, addend_sum} + {1'b0, addend_carry};
        {carry1_r, sum1_r} <= {1'b0, addend_sum} + {1'b0, addend_carry} + (GROUP_W + 1)'(1);
      end

      assign carry_in[g+1] = carry_in[g] ? carry1_r : carry0_r;
    end else begin : g_top
      always_ff @(posedge i_clk) begin
        sum0_r <= addend_sum + addend_carry;
        sum1_r <= addend_sum + addend_carry + GROUP_W'(1);
      end
    end

    assign product[LSB+:GROUP_W] = carry_in[g] ? sum1_r : sum0_r;
  end

  always_ff @(posedge i_clk) begin
    product_r <= product;
  end

  assign o_p = product_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (STAGES != FMUL_LAT) begin : g_latency_check
    $error("ino_factor_mul: %0d stages, FMUL_LAT is %0d", STAGES, FMUL_LAT);
  end

  if (FMUL_W % 2 != 0 || FPROD_W != 2 * FMUL_W || FPROD_W % GROUP_W != 0
      || CSA_SPLIT >= LEVELS) begin : g_shape_check
    $error("ino_factor_mul: unsupported operand width %0d", FMUL_W);
  end

endmodule
