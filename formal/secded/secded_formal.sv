// ============================================================================
// secded_formal.sv : proof harness for single and double flips
// ============================================================================

module secded_formal
  import ino_secded_pkg::*;
#(
    parameter  int DATA_W = 32,
    parameter  int FLIPS  = 1,
    parameter  int CHUNK  = 32,
    parameter  int FIRST  = -1,
    localparam int CODE_W = DATA_W + secded_check_w(DATA_W),
    localparam int CHUNKS = (CODE_W + CHUNK - 1) / CHUNK,
    localparam int IDX_W  = $clog2(CHUNK)
) (
    input logic [              DATA_W-1:0] i_data,
    input logic [CHUNKS*CHUNKS*IDX_W-1:0] i_index_a,
    input logic [CHUNKS*CHUNKS*IDX_W-1:0] i_index_b
);

  localparam int CHECK_W = secded_check_w(DATA_W);

  logic [DATA_W-1:0] data_in;
  logic [DATA_W-1:0] clean_data;
  logic              clean_single;
  logic              clean_double;
  logic [CHECK_W-1:0] check;
  logic [ CODE_W-1:0] code;

  // ==========================================================================
  // Encoder and clean decode
  // ==========================================================================
  assign data_in = i_data;

  ino_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data (data_in),
      .o_check(check)
  );

  assign code = {check, data_in};

  ino_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec_clean (
      .i_code    (code),
      .o_data    (clean_data),
      .o_single  (clean_single),
      .o_double  (clean_double),
      .o_syndrome()
  );

  always_comb begin
    assert (clean_data == data_in && !clean_single && !clean_double);
  end

  // ==========================================================================
  // Flipped decodes
  // ==========================================================================
  // The code word is cut into chunks of CHUNK bits. One decoder takes each
  // chunk (single flips) or each pair of chunks (double flips), with a free
  // flip position in each chunk, so every position or pair of positions is
  // covered, all with the same free data. FIRST >= 0 keeps the pairs whose
  // first chunk is FIRST, so a width can be split over several tasks. Flips
  // confined to a chunk leave the other encoder inputs equal to those of
  // the clean word, which the script shares after balancing the XOR trees.
  for (genvar i = 0; i < CHUNKS; i++) begin : g_first
    for (genvar j = i; j < ((FLIPS == 2) ? CHUNKS : i + 1); j++) begin : g_second
      if (FIRST < 0 || FIRST == i) begin : g_decode
        localparam int PAIR = i * CHUNKS + j;

        logic [ IDX_W-1:0] index_a;
        logic [ IDX_W-1:0] index_b;
        logic [ CHUNK-1:0] field_a;
        logic [ CHUNK-1:0] field_b;
        logic [CODE_W-1:0] flips;
        logic [DATA_W-1:0] data;
        logic              single;
        logic              double;

        assign index_a = i_index_a[PAIR*IDX_W+:IDX_W];
        assign index_b = i_index_b[PAIR*IDX_W+:IDX_W];
        assign field_a = CHUNK'(1) << index_a;
        assign field_b = (FLIPS == 2) ? (CHUNK'(1) << index_b) : '0;
        assign flips   = (CODE_W'(field_a) << (i * CHUNK)) ^ (CODE_W'(field_b) << (j * CHUNK));

        ino_secded_dec #(
            .DATA_W(DATA_W)
        ) u_dec (
            .i_code    (code ^ flips),
            .o_data    (data),
            .o_single  (single),
            .o_double  (double),
            .o_syndrome()
        );

        always_comb begin
          assume (i * CHUNK + int'(index_a) < CODE_W);
          if (FLIPS == 2) begin
            assume (j * CHUNK + int'(index_b) < CODE_W);
            assume (i != j || index_a != index_b);
            assert (double && !single);
          end else begin
            assert (data == data_in && single && !double);
          end
        end
      end
    end
  end

endmodule
