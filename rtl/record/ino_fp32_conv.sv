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
  // Stage 1: normalize
  // ==========================================================================
  logic [IN_W-1:0] norm_step [LZ_W+1];
  logic [LZ_W-1:0] lead_zeros;

  assign norm_step[0] = i_value;

  // Shift out leading zeros in halving steps, widest first
  for (genvar i = 0; i < LZ_W; i++) begin : g_norm
    localparam int STEP = 1 << (LZ_W - 1 - i);
    logic top_zero;

    assign top_zero     = norm_step[i][IN_W-1-:STEP] == '0;
    assign norm_step[i+1] = top_zero ? (norm_step[i] << STEP) : norm_step[i];
    assign lead_zeros[LZ_W-1-i] = top_zero;
  end

  logic [IN_W-1:0]  norm_r;
  logic [EXP_W-1:0] exp_r;
  logic             zero_r;

  always_ff @(posedge i_clk) begin
    norm_r <= norm_step[LZ_W];
    exp_r  <= EXP_W'(EXP_TOP) - EXP_W'(lead_zeros);
    zero_r <= i_value == '0;
  end

  // ==========================================================================
  // Stage 2: round
  // ==========================================================================
  logic        round_up;
  logic [30:0] magnitude;

  // A carry out of the fraction steps the exponent, as the format intends
  always_comb begin
    round_up  = norm_r[GUARD] & ((|norm_r[GUARD-1:0]) | norm_r[GUARD+1]);
    magnitude = {exp_r, norm_r[IN_W-2-:MANT_W-1]} + 31'(round_up);
  end

  always_ff @(posedge i_clk) begin
    o_float <= zero_r ? '0 : {1'b0, magnitude};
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
