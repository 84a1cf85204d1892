// ============================================================================
// ino_secded_enc.sv : Hsiao SECDED encoder
// ============================================================================

module ino_secded_enc
  import ino_secded_pkg::*;
#(
    parameter int DATA_W  = 32,
    parameter int CHECK_W = secded_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] i_data,
    output logic [CHECK_W-1:0] o_check
);

  localparam secded_matrix_t MATRIX = secded_matrix(DATA_W, CHECK_W);

  // ==========================================================================
  // Check bits
  // ==========================================================================
  always_comb begin
    for (int row = 0; row < CHECK_W; row++) begin
      o_check[row] = 1'b0;
      for (int column = 0; column < DATA_W; column++) begin
        if (MATRIX[column][row]) begin
          o_check[row] ^= i_data[column];
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (DATA_W >= 4 && DATA_W <= SECDED_MAX_DATA_W)
    else $fatal(1, "ino_secded_enc: DATA_W %0d out of range", DATA_W);
    assert (CHECK_W == secded_check_w(DATA_W))
    else $fatal(1, "ino_secded_enc: CHECK_W must be left at its default");
  end
`endif

endmodule
