// ============================================================================
// tb_secded.sv : encoder and decoder side by side for cocotb
// ============================================================================

module tb_secded
  import ino_secded_pkg::*;
#(
    parameter int DATA_W = 32
) (
    input  logic [                DATA_W-1:0] i_data,
    output logic [ secded_code_w(DATA_W)-1:0] o_code,
    input  logic [ secded_code_w(DATA_W)-1:0] i_code,
    output logic [                DATA_W-1:0] o_data,
    output logic                              o_single,
    output logic                              o_double,
    output logic [secded_check_w(DATA_W)-1:0] o_syndrome
);

  logic [secded_check_w(DATA_W)-1:0] check;

  ino_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data (i_data),
      .o_check(check)
  );

  assign o_code = {check, i_data};

  ino_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .i_code    (i_code),
      .o_data    (o_data),
      .o_single  (o_single),
      .o_double  (o_double),
      .o_syndrome(o_syndrome)
  );

endmodule
