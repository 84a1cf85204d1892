// ============================================================================
// ino_ram_macro.sv : one ASAP7 SRAM macro picked by table index
// ============================================================================

module ino_ram_macro
  import ino_ram_pkg::*;
#(
    parameter int MACRO = FAKERAM7_256X32,
    parameter int WORDS = MACROS[MACRO].words,
    parameter int WIDTH = MACROS[MACRO].width,
    parameter int ADDR_W = $clog2(WORDS)
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // ==========================================================================
  // Macro
  // ==========================================================================
  if (MACRO == FAKERAM7_2048X39) begin : g_macro
    fakeram7_2048x39 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO == FAKERAM7_256X256) begin : g_macro
    fakeram7_256x256 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO == FAKERAM7_64X256) begin : g_macro
    fakeram7_64x256 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO == FAKERAM7_256X34) begin : g_macro
    fakeram7_256x34 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO == FAKERAM7_256X32) begin : g_macro
    fakeram7_256x32 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO == FAKERAM7_128X64) begin : g_macro
    fakeram7_128x64 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO == FAKERAM7_64X28) begin : g_macro
    fakeram7_64x28 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO == FAKERAM7_64X25) begin : g_macro
    fakeram7_64x25 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO == FAKERAM7_64X21) begin : g_macro
    fakeram7_64x21 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (MACRO >= 0 && MACRO < RAM_MACROS)
    else $fatal(1, "ino_ram_macro: no macro %0d", MACRO);
  end
`endif

endmodule
