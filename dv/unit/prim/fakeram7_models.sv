// ============================================================================
// fakeram7_models.sv : simulation models of the ASAP7 SRAM macros
// ============================================================================

// Read data is undefined after a write or an idle cycle, so the wrapper's
// hold path is exercised.
`define INO_FAKERAM_MODEL(NAME, WORDS, WIDTH) \
module NAME ( \
  input  logic                       clk, \
  input  logic                       ce_in, \
  input  logic                       we_in, \
  input  logic [$clog2(WORDS)-1:0]   addr_in, \
  input  logic [WIDTH-1:0]           wd_in, \
  output logic [WIDTH-1:0]           rd_out \
); \
  logic [WIDTH-1:0] mem[0:WORDS-1]; \
  always_ff @(posedge clk) begin \
    if (ce_in && we_in) begin \
      mem[addr_in] <= wd_in; \
      rd_out       <= 'x; \
    end else if (ce_in) begin \
      rd_out <= mem[addr_in]; \
    end else begin \
      rd_out <= 'x; \
    end \
  end \
endmodule

`INO_FAKERAM_MODEL(fakeram7_2048x39, 2048, 39)
`INO_FAKERAM_MODEL(fakeram7_256x256, 256, 256)
`INO_FAKERAM_MODEL(fakeram7_64x256, 64, 256)
`INO_FAKERAM_MODEL(fakeram7_256x34, 256, 34)
`INO_FAKERAM_MODEL(fakeram7_256x32, 256, 32)
`INO_FAKERAM_MODEL(fakeram7_128x64, 128, 64)
`INO_FAKERAM_MODEL(fakeram7_64x28, 64, 28)
`INO_FAKERAM_MODEL(fakeram7_64x25, 64, 25)
`INO_FAKERAM_MODEL(fakeram7_64x21, 64, 21)

`undef INO_FAKERAM_MODEL
