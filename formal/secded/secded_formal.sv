// ============================================================================
// secded_formal.sv : proof harness for single and double flips
// ============================================================================

module secded_formal
  import ino_secded_pkg::*;
#(
    parameter int DATA_W    = 32,
    parameter int FLIPS     = 1,
    parameter int FREE_DATA = 1
) (
    input logic [                       DATA_W-1:0] i_data,
    input logic [$clog2(secded_code_w(DATA_W))-1:0] i_bit_a,
    input logic [$clog2(secded_code_w(DATA_W))-1:0] i_bit_b
);

  localparam int CHECK_W = secded_check_w(DATA_W);
  localparam int CODE_W = DATA_W + CHECK_W;

  logic [ DATA_W-1:0] data;
  logic [CHECK_W-1:0] check;
  logic [ CODE_W-1:0] code;
  logic [ CODE_W-1:0] flips;
  logic [ DATA_W-1:0] clean_data;
  logic               clean_single;
  logic               clean_double;
  logic [ DATA_W-1:0] flipped_data;
  logic               flipped_single;
  logic               flipped_double;

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // With FREE_DATA = 0 the data word is zero. The encoder is then checked to
  // be a pure XOR network with a zero code for zero data, so it is linear
  // and the syndrome of a flipped word does not depend on the data.
  assign data  = (FREE_DATA != 0) ? i_data : '0;
  assign flips = (CODE_W'(1) << i_bit_a) ^ ((FLIPS == 2) ? (CODE_W'(1) << i_bit_b) : '0);

  // ==========================================================================
  // Encoder and decoders
  // ==========================================================================
  ino_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data (data),
      .o_check(check)
  );

  assign code = {check, data};

  ino_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec_clean (
      .i_code    (code),
      .o_data    (clean_data),
      .o_single  (clean_single),
      .o_double  (clean_double),
      .o_syndrome()
  );

  ino_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec_flipped (
      .i_code    (code ^ flips),
      .o_data    (flipped_data),
      .o_single  (flipped_single),
      .o_double  (flipped_double),
      .o_syndrome()
  );

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    assume (int'(i_bit_a) < CODE_W);
    assume (int'(i_bit_b) < CODE_W);
    assume (i_bit_a != i_bit_b);
    assert (clean_data == data && !clean_single && !clean_double);
    if (FREE_DATA == 0) begin
      assert (check == '0);
    end
    if (FLIPS == 1) begin
      assert (flipped_data == data && flipped_single && !flipped_double);
    end else begin
      assert (flipped_double && !flipped_single);
    end
  end

endmodule
