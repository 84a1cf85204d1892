// ============================================================================
// ino_fp32_conv.sv : fixed point to binary32, round to nearest even
// ============================================================================

module ino_fp32_conv #(
  parameter int IN_W = 48,
  parameter int FRAC = 16
) (
  input  logic            i_clk,
  input  logic [IN_W-1:0] i_value,
  output logic [31:0]     o_float
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int LZ_W     = $clog2(IN_W);
  localparam int MANT_W   = 24;
  localparam int EXP_W    = 8;
  localparam int BIAS     = 127;
  localparam int EXP_TOP  = BIAS - FRAC + IN_W - 1;
  localparam int GUARD    = IN_W - MANT_W - 1;

  // ==========================================================================
  // Stage 1: leading zeros
  // ==========================================================================
  // The value is padded with ones below its LSB, so the tree never sees an
  // all-zero word and a zero value is flagged on its own.
  localparam int PAD_W = 1 << LZ_W;

  logic [PAD_W-1:0] padded;

  assign padded = {i_value, {(PAD_W - IN_W){1'b1}}};

  logic [PAD_W-1:0]           tree_zero [LZ_W+1];
  logic [PAD_W-1:0][LZ_W-1:0] tree_count[LZ_W+1];

  for (genvar n = 0; n < PAD_W; n++) begin : g_leaf
    assign tree_zero[0][n]  = ~padded[PAD_W-1-n];
    assign tree_count[0][n] = '0;
  end

  // Node n of level l covers bits PAD_W-1-n*2^l downwards
  for (genvar l = 0; l < LZ_W; l++) begin : g_level
    for (genvar n = 0; n < (PAD_W >> (l + 1)); n++) begin : g_node
      logic left_zero;

      assign left_zero             = tree_zero[l][2*n];
      assign tree_zero[l+1][n]     = left_zero & tree_zero[l][2*n+1];
      assign tree_count[l+1][n]    = left_zero
                                     ? (tree_count[l][2*n+1] | LZ_W'(1 << l))
                                     : tree_count[l][2*n];
    end
    for (genvar n = (PAD_W >> (l + 1)); n < PAD_W; n++) begin : g_unused
      assign tree_zero[l+1][n]  = 1'b0;
      assign tree_count[l+1][n] = '0;
    end
  end

  logic [IN_W-1:0] value_r;
  logic [LZ_W-1:0] lead_zeros_r;
  logic            zero_r;

  always_ff @(posedge i_clk) begin
    value_r      <= i_value;
    lead_zeros_r <= tree_count[LZ_W][0];
    zero_r       <= i_value == '0;
  end

  // ==========================================================================
  // Stage 2: normalize
  // ==========================================================================
  logic [IN_W-1:0]  norm_r;
  logic [EXP_W-1:0] exp_r;
  logic             norm_zero_r;

  always_ff @(posedge i_clk) begin
    norm_r      <= value_r << lead_zeros_r;
    exp_r       <= EXP_W'(EXP_TOP) - EXP_W'(lead_zeros_r);
    norm_zero_r <= zero_r;
  end

  // ==========================================================================
  // Stage 3: round
  // ==========================================================================
  logic        round_up;
  logic [30:0] magnitude;

  // A carry out of the fraction steps the exponent, as the format intends
  always_comb begin
    round_up  = norm_r[GUARD] & ((|norm_r[GUARD-1:0]) | norm_r[GUARD+1]);
    magnitude = {exp_r, norm_r[IN_W-2-:MANT_W-1]} + 31'(round_up);
  end

  always_ff @(posedge i_clk) begin
    o_float <= norm_zero_r ? '0 : {1'b0, magnitude};
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  initial begin
    if (IN_W <= MANT_W + 1 || EXP_TOP >= 255 || EXP_TOP - IN_W + 1 <= 0) begin
      $fatal(1, "fixed point range outside normal binary32");
    end
  end

endmodule
