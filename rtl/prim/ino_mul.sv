// ============================================================================
// ino_mul.sv : pipelined Booth multiplier with a carry-save tree
// ============================================================================

module ino_mul
  import ino_pkg::*;
#(
    parameter int A_W     = 25,
    parameter int B_W     = 25,
    parameter int SIGNED  = 1,
    parameter int LATENCY = MUL_LAT
) (
    input  logic               i_clk,
    input  logic [    A_W-1:0] i_a,
    input  logic [    B_W-1:0] i_b,
    output logic [A_W+B_W-1:0] o_p
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  // Both operands get one extra zero or sign bit, so an unsigned product is
  // formed as a signed one. The narrower operand is recoded.
  localparam int P_W = A_W + B_W;
  localparam int WIDE_W = (B_W >= A_W) ? B_W : A_W;
  localparam int NARROW_W = (B_W >= A_W) ? A_W : B_W;
  localparam int MCAND_W = WIDE_W + 1;
  localparam int DIGITS = (NARROW_W + 2) / 2;
  localparam int RECODE_W = 2 * DIGITS;
  localparam int PP_W = MCAND_W + 1;
  localparam int ROWS = DIGITS + 1;

  // ==========================================================================
  // Functions
  // ==========================================================================
  function automatic int rows_after(input int rows);
    return 2 * (rows / 3) + rows % 3;
  endfunction

  function automatic int rows_at(input int rows, input int level);
    int count;
    count = rows;
    for (int l = 0; l < level; l++) begin
      count = rows_after(count);
    end
    return count;
  endfunction

  function automatic int tree_levels(input int rows);
    int count;
    int levels;
    count  = rows;
    levels = 0;
    for (int l = 0; l < 32; l++) begin
      if (count > 2) begin
        count  = rows_after(count);
        levels = levels + 1;
      end
    end
    return levels;
  endfunction

  // Every row has its sign bit inverted in place of a sign extension. One
  // constant row takes the sign weights back off.
  function automatic logic [P_W-1:0] sign_constant();
    logic [P_W-1:0] value;
    value = '0;
    for (int d = 0; d < DIGITS; d++) begin
      if (PP_W - 1 + 2 * d < P_W) begin
        value = value - (P_W'(1) << (PP_W - 1 + 2 * d));
      end
    end
    return value;
  endfunction

  localparam int LEVELS = tree_levels(ROWS);
  localparam logic [P_W-1:0] SIGN_CONSTANT = sign_constant();

  // ==========================================================================
  // Operands
  // ==========================================================================
  logic [  WIDE_W-1:0] wide;
  logic [NARROW_W-1:0] narrow;
  logic [ MCAND_W-1:0] mcand;
  logic [  RECODE_W:0] recode;

  if (B_W >= A_W) begin : g_wide_b
    assign wide   = i_b;
    assign narrow = i_a;
  end else begin : g_wide_a
    assign wide   = i_a;
    assign narrow = i_b;
  end

  // Bit 0 of recode is the zero below the least significant bit
  assign mcand  = {(SIGNED != 0) && wide[WIDE_W-1], wide};
  assign recode = {{(RECODE_W - NARROW_W) {(SIGNED != 0) && narrow[NARROW_W-1]}}, narrow, 1'b0};

  // ==========================================================================
  // Radix-4 Booth recoding
  // ==========================================================================
  // Digit d is -2 x r[2d+1] + r[2d] + r[2d-1]. From LATENCY 3 on the digit
  // selects and the multiplicand are registered in a stage of their own,
  // which takes the recoding and the operand fan-out off the tree stage.
  logic [ DIGITS-1:0] one;
  logic [ DIGITS-1:0] two;
  logic [ DIGITS-1:0] negate;
  logic [ DIGITS-1:0] one_q;
  logic [ DIGITS-1:0] two_q;
  logic [ DIGITS-1:0] negate_q;
  logic [MCAND_W-1:0] mcand_q;

  for (genvar d = 0; d < DIGITS; d++) begin : g_recode
    logic [2:0] bits;

    assign bits      = recode[2*d+:3];
    assign one[d]    = bits[1] ^ bits[0];
    assign two[d]    = (bits[2] & ~bits[1] & ~bits[0]) | (~bits[2] & bits[1] & bits[0]);
    assign negate[d] = bits[2];
  end

  if (LATENCY >= 3) begin : g_recode_stage
    logic [ DIGITS-1:0] one_r;
    logic [ DIGITS-1:0] two_r;
    logic [ DIGITS-1:0] negate_r;
    logic [MCAND_W-1:0] mcand_r;

    always_ff @(posedge i_clk) begin
      one_r    <= one;
      two_r    <= two;
      negate_r <= negate;
      mcand_r  <= mcand;
    end

    assign one_q    = one_r;
    assign two_q    = two_r;
    assign negate_q = negate_r;
    assign mcand_q  = mcand_r;
  end else begin : g_recode_wire
    assign one_q    = one;
    assign two_q    = two;
    assign negate_q = negate;
    assign mcand_q  = mcand;
  end

  // ==========================================================================
  // Partial product rows
  // ==========================================================================
  // A negative row is inverted, and its +1 goes into a free bit of the
  // next row.
  logic [P_W-1:0] booth_rows[ROWS];

  for (genvar d = 0; d < DIGITS; d++) begin : g_row
    logic [PP_W-1:0] magnitude;
    logic [PP_W-1:0] partial;
    logic [ P_W-1:0] placed;

    assign magnitude = ({PP_W{one_q[d]}} & {mcand_q[MCAND_W-1], mcand_q})
                     | ({PP_W{two_q[d]}} & {mcand_q, 1'b0});
    assign partial = magnitude ^ {PP_W{negate_q[d]}};
    assign placed = P_W'({~partial[PP_W-1], partial[PP_W-2:0]}) << (2 * d);

    if (d == 0) begin : g_first
      assign booth_rows[d] = placed;
    end else begin : g_next
      assign booth_rows[d] = placed | (P_W'(negate_q[d-1]) << (2 * (d - 1)));
    end
  end

  assign booth_rows[DIGITS] = SIGN_CONSTANT | (P_W'(negate_q[DIGITS-1]) << (2 * (DIGITS - 1)));

  // ==========================================================================
  // Carry-save tree
  // ==========================================================================
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int IN_ROWS = rows_at(ROWS, l);
    localparam int OUT_ROWS = rows_after(IN_ROWS);
    localparam int TRIPLES = IN_ROWS / 3;

    logic [P_W-1:0] in_rows [ IN_ROWS];
    logic [P_W-1:0] out_rows[OUT_ROWS];

    if (l == 0) begin : g_from_booth
      assign in_rows = booth_rows;
    end else begin : g_from_level
      assign in_rows = g_level[l-1].out_rows;
    end

    for (genvar t = 0; t < TRIPLES; t++) begin : g_compress
      logic [P_W-1:0] x;
      logic [P_W-1:0] y;
      logic [P_W-1:0] z;

      assign x               = in_rows[3*t];
      assign y               = in_rows[3*t+1];
      assign z               = in_rows[3*t+2];
      assign out_rows[2*t]   = x ^ y ^ z;
      assign out_rows[2*t+1] = ((x & y) | (x & z) | (y & z)) << 1;
    end

    for (genvar r = 3 * TRIPLES; r < IN_ROWS; r++) begin : g_pass
      assign out_rows[r-TRIPLES] = in_rows[r];
    end
  end

  logic [P_W-1:0] save_r;
  logic [P_W-1:0] carry_r;

  always_ff @(posedge i_clk) begin
    save_r  <= g_level[LEVELS-1].out_rows[0];
    carry_r <= g_level[LEVELS-1].out_rows[1];
  end

  // ==========================================================================
  // Final add
  // ==========================================================================
  // At LATENCY 4 the carry-propagate add is split in two parts, one stage
  // each, so no stage holds a carry chain of the whole product. The split
  // sits three bits above the middle, where the low and the high chains came
  // out about equally long in synthesis of the 25 x 25 product.
  logic [P_W-1:0] product_r;

  if (LATENCY == 4) begin : g_split_add
    localparam int LOW_W = ((P_W + 6) / 2 < P_W) ? (P_W + 6) / 2 : P_W - 1;
    localparam int HIGH_W = P_W - LOW_W;

    logic [ LOW_W-1:0] low_r;
    logic              low_carry_r;
    logic [HIGH_W-1:0] save_high_r;
    logic [HIGH_W-1:0] carry_high_r;

    always_ff @(posedge i_clk) begin
      {low_carry_r, low_r} <= {1'b0, save_r[LOW_W-1:0]} + {1'b0, carry_r[LOW_W-1:0]};
      save_high_r          <= save_r[P_W-1:LOW_W];
      carry_high_r         <= carry_r[P_W-1:LOW_W];
    end

    always_ff @(posedge i_clk) begin
      product_r <= {save_high_r + carry_high_r + HIGH_W'(low_carry_r), low_r};
    end
  end else begin : g_whole_add
    always_ff @(posedge i_clk) begin
      product_r <= save_r + carry_r;
    end
  end

  assign o_p = product_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (A_W >= 2 && B_W >= 2 && SIGNED inside {0, 1} && LATENCY inside {2, 3, 4})
    else $fatal(1, "ino_mul: bad parameters");
  end
`endif

endmodule
