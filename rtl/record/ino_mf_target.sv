// ============================================================================
// ino_mf_target.sv : matched-filter thresholds, order key and binary32
// ============================================================================

module ino_mf_target
  import ino_pkg::*;
(
  input  logic                       i_clk,
  input  logic [MF_F_W-1:0]          i_value,
  input  logic [EV_W-1:0]            i_exp,
  input  logic [MF_THR_W-1:0]        i_thr,
  input  logic [MF_THR_W-1:0]        i_excl_thr,
  output logic                       o_over,
  output logic                       o_excl_over,
  output logic [MF_KEY_W-1:0]        o_key,
  output logic [31:0]                o_float
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int LZ_W     = $clog2(MF_F_W) + 1;
  localparam int LEVELS   = $clog2(MF_F_W);
  localparam int AMOUNT_W = $clog2(MF_F_W);
  localparam int NORM_W   = MF_F_W + 1;
  localparam int EXP_W    = 8;
  localparam int MANT_W   = 24;
  localparam int FRAC_W   = MF_F_W - 1;
  localparam int GUARD    = MF_F_W - MANT_W - 1;

  // |F| x 2^(ev - 32) with the leading one of |F| at bit 63 - lz has the
  // biased exponent 127 + 31 + ev - lz
  localparam int EXP_BASE = 127 + 31;

  // Class field of the key
  localparam logic [1:0] CLASS_NEG  = 2'd0;
  localparam logic [1:0] CLASS_ZERO = 2'd1;
  localparam logic [1:0] CLASS_POS  = 2'd2;

  // ==========================================================================
  // Stage 1: threshold shift and leading zeros
  // ==========================================================================
  // f >= T / 2^16 is F >= T x 2^(16 - ev), and for an integer T that is
  // floor(F / 2^(16 - ev)) >= T. The shift runs 1 to 64, taken as a fixed
  // shift by one and a variable one of 0 to 63.
  logic [AMOUNT_W-1:0] shift;
  logic [MF_F_W-1:0]  halved;
  logic [MF_F_W-1:0]  quotient;

  assign shift    = AMOUNT_W'(MF_THR_FRAC - 1) - i_exp[AMOUNT_W-1:0];
  assign halved   = {i_value[MF_F_W-1], i_value[MF_F_W-1:1]};
  assign quotient = MF_F_W'($signed(halved) >>> shift);

  // Leading zeros of the ones' complement magnitude, which is |F| - 1 for a
  // negative F. The count comes out one short only for a power of two, and
  // the normalize stage catches that in its carry bit. The increment to |F|
  // waits for stage 2, because the lane select already fills this cycle.
  logic              sign;
  logic [MF_F_W-1:0] ones;

  assign sign = i_value[MF_F_W-1];
  assign ones = i_value ^ {MF_F_W{sign}};

  logic [MF_F_W-1:0]              tree_zero [LEVELS+1];
  logic [MF_F_W-1:0][AMOUNT_W-1:0] tree_count[LEVELS+1];

  for (genvar n = 0; n < MF_F_W; n++) begin : g_leaf
    assign tree_zero[0][n]  = ~ones[MF_F_W-1-n];
    assign tree_count[0][n] = '0;
  end

  // Node n of level l covers bits MF_F_W-1-n*2^l downwards
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    for (genvar n = 0; n < (MF_F_W >> (l + 1)); n++) begin : g_node
      logic left_zero;

      assign left_zero          = tree_zero[l][2*n];
      assign tree_zero[l+1][n]  = left_zero & tree_zero[l][2*n+1];
      assign tree_count[l+1][n] = left_zero
                                  ? (tree_count[l][2*n+1] | AMOUNT_W'(1 << l))
                                  : tree_count[l][2*n];
    end
    for (genvar n = (MF_F_W >> (l + 1)); n < MF_F_W; n++) begin : g_unused
      assign tree_zero[l+1][n]  = 1'b0;
      assign tree_count[l+1][n] = '0;
    end
  end

  logic [MF_F_W-1:0] quotient_r;
  logic [MF_F_W-1:0] ones_r;
  logic [LZ_W-1:0]   lead_zeros_r;
  logic [EV_W-1:0]   exp_r;
  logic              sign_r;
  logic              zero_r;

  always_ff @(posedge i_clk) begin
    quotient_r   <= quotient;
    ones_r       <= ones;
    lead_zeros_r <= tree_zero[LEVELS][0] ? LZ_W'(MF_F_W) : {1'b0, tree_count[LEVELS][0]};
    exp_r        <= i_exp;
    sign_r       <= sign;
    zero_r       <= i_value == '0;
  end

  // ==========================================================================
  // Stage 2: compares and normalize
  // ==========================================================================
  // The quotient is compared in 32 bits when it fits, else by its sign
  logic quotient_fits;

  assign quotient_fits = (&quotient_r[MF_F_W-1:MF_THR_W-1])
                         | ~(|quotient_r[MF_F_W-1:MF_THR_W-1]);

  always_comb begin
    if (quotient_fits) begin
      o_over      = $signed(quotient_r[MF_THR_W-1:0]) >= $signed(i_thr);
      o_excl_over = $signed(quotient_r[MF_THR_W-1:0]) >= $signed(i_excl_thr);
    end else begin
      o_over      = ~quotient_r[MF_F_W-1];
      o_excl_over = ~quotient_r[MF_F_W-1];
    end
  end

  // A power of two lands in the carry bit with a zero fraction below it. The
  // exponent is formed modulo 256, which holds every result in range.
  logic [MF_F_W-1:0] magnitude;
  logic [NORM_W-1:0] norm;
  logic [EXP_W-1:0]  biased;

  assign magnitude = ones_r + MF_F_W'(sign_r);
  assign norm      = {1'b0, magnitude} << lead_zeros_r;
  assign biased    = EXP_W'(EXP_BASE) + exp_r - EXP_W'(lead_zeros_r) + EXP_W'(norm[NORM_W-1]);

  logic [MF_KEY_W-1:0] key_r;
  logic [FRAC_W-1:0]   frac_r;
  logic [EXP_W-1:0]    biased_r;
  logic                float_sign_r;
  logic                float_zero_r;

  always_ff @(posedge i_clk) begin
    if (zero_r) begin
      key_r <= {CLASS_ZERO, {(MF_KEY_W - 2) {1'b0}}};
    end else if (sign_r) begin
      key_r <= {CLASS_NEG, ~biased, ~norm[FRAC_W-1:0]};
    end else begin
      key_r <= {CLASS_POS, biased, norm[FRAC_W-1:0]};
    end
    frac_r       <= norm[FRAC_W-1:0];
    biased_r     <= biased;
    float_sign_r <= sign_r;
    float_zero_r <= zero_r;
  end

  assign o_key = key_r;

  // ==========================================================================
  // Stage 3: round
  // ==========================================================================
  logic        round_up;
  logic [30:0] rounded;

  always_comb begin
    round_up = frac_r[GUARD] & ((|frac_r[GUARD-1:0]) | frac_r[GUARD+1]);
    rounded  = {biased_r, frac_r[FRAC_W-1-:MANT_W-1]} + 31'(round_up);
  end

  always_ff @(posedge i_clk) begin
    o_float <= float_zero_r ? '0 : {float_sign_r, rounded};
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (EV_MAX - EV_MIN >= MF_F_W || EXP_BASE + EV_MAX + 2 >= 255
      || EXP_BASE + EV_MIN - MF_F_W <= 0) begin : g_range
    $error("matched-filter exponent range outside normal binary32");
  end

endmodule
