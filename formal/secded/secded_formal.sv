// ============================================================================
// secded_formal.sv : proof harness, every single and double flip
// ============================================================================

module secded_formal
  import ino_secded_pkg::*;
#(
  parameter int DATA_W    = 32,
  parameter int FREE_DATA = 1
) (
  input logic [DATA_W-1:0]                        i_data,
  input logic [$clog2(secded_code_w(DATA_W))-1:0] i_bit_a,
  input logic [$clog2(secded_code_w(DATA_W))-1:0] i_bit_b
);

  localparam int CODE_W = secded_code_w(DATA_W);

  logic [DATA_W-1:0] data;
  logic [CODE_W-1:0] code;
  logic [CODE_W-1:0] flip_a;
  logic [CODE_W-1:0] flip_b;
  logic [DATA_W-1:0] clean_data;
  logic              clean_single;
  logic              clean_double;
  logic [DATA_W-1:0] single_data;
  logic              single_single;
  logic              single_double;
  logic              double_single;
  logic              double_double;

  // With FREE_DATA = 0 the data word is zero. The code is linear, so the
  // result then covers every data word (see the linearity task).
  assign data   = (FREE_DATA != 0) ? i_data : '0;
  assign flip_a = CODE_W'(1) << i_bit_a;
  assign flip_b = CODE_W'(1) << i_bit_b;

  // ==========================================================================
  // Encoder and three decoders
  // ==========================================================================
  ino_secded_enc #(
    .DATA_W (DATA_W)
  ) u_enc (
    .i_data  (data),
    .o_check (),
    .o_code  (code)
  );

  ino_secded_dec #(
    .DATA_W (DATA_W)
  ) u_dec_clean (
    .i_code     (code),
    .o_data     (clean_data),
    .o_single   (clean_single),
    .o_double   (clean_double),
    .o_syndrome ()
  );

  ino_secded_dec #(
    .DATA_W (DATA_W)
  ) u_dec_single (
    .i_code     (code ^ flip_a),
    .o_data     (single_data),
    .o_single   (single_single),
    .o_double   (single_double),
    .o_syndrome ()
  );

  ino_secded_dec #(
    .DATA_W (DATA_W)
  ) u_dec_double (
    .i_code     (code ^ flip_a ^ flip_b),
    .o_data     (),
    .o_single   (double_single),
    .o_double   (double_double),
    .o_syndrome ()
  );

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    assume (int'(i_bit_a) < CODE_W);
    assume (int'(i_bit_b) < CODE_W);
    assume (i_bit_a != i_bit_b);
    assert (clean_data == data && !clean_single && !clean_double);
    assert (single_data == data && single_single && !single_double);
    assert (double_double && !double_single);
  end

endmodule
