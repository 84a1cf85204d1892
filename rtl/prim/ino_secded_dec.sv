// ============================================================================
// ino_secded_dec.sv : Hsiao SECDED decoder and corrector
// ============================================================================

module ino_secded_dec
  import ino_secded_pkg::*;
#(
    parameter int DATA_W  = 32,
    parameter int CHECK_W = secded_check_w(DATA_W),
    parameter int CODE_W  = DATA_W + CHECK_W
) (
    input  logic [ CODE_W-1:0] i_code,
    output logic [ DATA_W-1:0] o_data,
    output logic               o_single,
    output logic               o_double,
    output logic [CHECK_W-1:0] o_syndrome
);

  localparam secded_matrix_t MATRIX = secded_matrix(DATA_W, CHECK_W);

  logic [ DATA_W-1:0] data;
  logic [CHECK_W-1:0] stored_check;
  logic [CHECK_W-1:0] recomputed_check;
  logic [ DATA_W-1:0] data_hit;
  logic               check_hit;

  assign data         = i_code[DATA_W-1:0];
  assign stored_check = i_code[CODE_W-1:DATA_W];

  // ==========================================================================
  // Syndrome
  // ==========================================================================
  ino_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data (data),
      .o_check(recomputed_check)
  );

  assign o_syndrome = recomputed_check ^ stored_check;

  // ==========================================================================
  // Error location
  // ==========================================================================
  always_comb begin
    for (int column = 0; column < DATA_W; column++) begin
      data_hit[column] = (o_syndrome == MATRIX[column][CHECK_W-1:0]);
    end
    check_hit = 1'b0;
    for (int row = 0; row < CHECK_W; row++) begin
      check_hit |= (o_syndrome == (CHECK_W'(1) << row));
    end
  end

  // ==========================================================================
  // Correction and flags
  // ==========================================================================
  // An odd syndrome that matches no column comes from three or more flips,
  // so it is flagged uncorrectable together with the even ones.
  assign o_data   = data ^ data_hit;
  assign o_single = (|data_hit) | check_hit;
  assign o_double = (|o_syndrome) & ~o_single;

endmodule
