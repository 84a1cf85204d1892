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
  localparam int SYNDROMES = 1 << CHECK_W;

  // Syndromes of one flip, a data column or a check bit
  function automatic logic [SYNDROMES-1:0] single_syndromes();
    logic [SYNDROMES-1:0] single;
    single = '0;
    for (int column = 0; column < DATA_W; column++) begin
      single[MATRIX[column][CHECK_W-1:0]] = 1'b1;
    end
    for (int row = 0; row < CHECK_W; row++) begin
      single[1<<row] = 1'b1;
    end
    return single;
  endfunction

  localparam logic [SYNDROMES-1:0] SINGLE = single_syndromes();

  logic [ DATA_W-1:0] data;
  logic [CHECK_W-1:0] stored_check;
  logic [CHECK_W-1:0] recomputed_check;
  logic [ DATA_W-1:0] data_hit;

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
  end

  // ==========================================================================
  // Correction and flags
  // ==========================================================================
  // An odd syndrome that matches no column comes from three or more flips,
  // so it is flagged uncorrectable together with the even ones. The flags
  // are looked up by syndrome rather than ORed over the column matches,
  // because they steer the write-back and the walker's wait late in the
  // cycle, and the matches hang on the wide fan-out of the syndrome bits.
  assign o_data   = data ^ data_hit;
  assign o_single = SINGLE[o_syndrome];
  assign o_double = (|o_syndrome) & ~o_single;

endmodule
