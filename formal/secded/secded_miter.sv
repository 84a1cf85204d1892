// ============================================================================
// secded_miter.sv : SECDED flip miter for a BDD proof
// ============================================================================

module secded_miter
  import ino_secded_pkg::*;
#(
    parameter  int DATA_W = 32,
    parameter  int FLIPS  = 2,
    localparam int CODE_W = DATA_W + secded_check_w(DATA_W),
    localparam int IDX_W  = $clog2(CODE_W)
) (
    input  logic [DATA_W-1:0] i_data,
    input  logic [ IDX_W-1:0] i_index_a,
    input  logic [ IDX_W-1:0] i_index_b,
    output logic              o_bad
);

  localparam int CHECK_W = secded_check_w(DATA_W);

  logic [CHECK_W-1:0] check;
  logic [ CODE_W-1:0] code;
  logic [ DATA_W-1:0] clean_data;
  logic               clean_single;
  logic               clean_double;
  logic [ CODE_W-1:0] flips;
  logic [ DATA_W-1:0] flipped_data;
  logic               flipped_single;
  logic               flipped_double;
  logic               legal;
  logic               clean_bad;
  logic               flipped_bad;

  // ==========================================================================
  // Encode and clean decode
  // ==========================================================================
  ino_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data (i_data),
      .o_check(check)
  );

  assign code = {check, i_data};

  ino_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec_clean (
      .i_code    (code),
      .o_data    (clean_data),
      .o_single  (clean_single),
      .o_double  (clean_double),
      .o_syndrome()
  );

  assign clean_bad = (clean_data != i_data) | clean_single | clean_double;

  // ==========================================================================
  // Flip positions
  // ==========================================================================
  always_comb begin
    for (int position = 0; position < CODE_W; position++) begin
      flips[position] = (i_index_a == IDX_W'(position));
      if (FLIPS == 2) begin
        flips[position] ^= (i_index_b == IDX_W'(position));
      end
    end
  end

  // Indices past the code word, or equal for two flips, are excluded
  always_comb begin
    legal = (int'(i_index_a) < CODE_W);
    if (FLIPS == 2) begin
      legal &= (int'(i_index_b) < CODE_W) & (i_index_a != i_index_b);
    end
  end

  // ==========================================================================
  // Flipped decode
  // ==========================================================================
  ino_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec_flipped (
      .i_code    (code ^ flips),
      .o_data    (flipped_data),
      .o_single  (flipped_single),
      .o_double  (flipped_double),
      .o_syndrome()
  );

  always_comb begin
    if (FLIPS == 2) begin
      flipped_bad = legal & ~(flipped_double & ~flipped_single);
    end else begin
      flipped_bad = legal & ~((flipped_data == i_data) & flipped_single & ~flipped_double);
    end
  end

  assign o_bad = clean_bad | flipped_bad;

endmodule
