// ============================================================================
// ino_regs_decode.sv : register map address decode
// ============================================================================

module ino_regs_decode
  import ino_pkg::*;
  import ino_regs_pkg::*;
#(
    parameter int PIXELS    = 1024,
    parameter int DET_BANDS = 64,
    parameter int SEGMENTS  = 4,
    parameter int TARGETS   = 0,
    parameter bit WRITE     = 1'b0
) (
    input  logic    [AXIL_ADDR_W-1:0] i_addr,
    output decode_t                   o_decode
);

  localparam int MASK_WORDS = ceil_div(PIXELS, 32);
  localparam int TRI = tri_entries(DET_BANDS);
  localparam int SIG_WORDS = DET_BANDS * TARGETS;

  function automatic logic in_range(input logic [AXIL_ADDR_W-1:0] addr,
                                    input logic [AXIL_ADDR_W-1:0] base, input int words);
    return (addr >= base) && ({1'b0, addr} < {1'b0, base} + (AXIL_ADDR_W + 1)'(4 * words));
  endfunction

  // ==========================================================================
  // Address decode
  // ==========================================================================
  always_comb begin
    o_decode = '0;
    if (i_addr >= LOG_BASE && i_addr < LOG_END) begin
      o_decode.window = ~WRITE;
      o_decode.select[WIN_LOG] = 1'b1;
      o_decode.offset = i_addr - LOG_BASE;
    end else if (i_addr[AXIL_ADDR_W-1:2] == REG_W_EXP[AXIL_ADDR_W-1:2]) begin
      o_decode.window = 1'b1;
      o_decode.select[WIN_COEF] = 1'b1;
      o_decode.offset = '0;
    end else if (i_addr == REG_UPLOAD_SEG || in_range(i_addr, REG_SEG_STATUS, SEGMENTS)) begin
      o_decode.local_reg = 1'b1;
    end else if (in_range(i_addr, BANDMAP_BASE, DET_BANDS)) begin
      o_decode.window = 1'b1;
      o_decode.select[WIN_BANDMAP] = 1'b1;
      o_decode.offset = i_addr - BANDMAP_BASE;
    end else if (in_range(i_addr, MASK_BASE, MASK_WORDS)) begin
      o_decode.window = 1'b1;
      o_decode.select[WIN_MASK] = 1'b1;
      o_decode.offset = i_addr - MASK_BASE;
    end else if (i_addr >= DIAG_BASE && i_addr < DIAG_END) begin
      o_decode.window = 1'b1;
      o_decode.select[WIN_DIAG] = 1'b1;
      o_decode.offset = i_addr - DIAG_BASE;
    end else if (in_range(i_addr, MU_BASE, DET_BANDS) || in_range(i_addr, W_BASE, TRI)) begin
      // Write-only upload windows read as zero without a unit access
      o_decode.window = WRITE;
      o_decode.write_only = ~WRITE;
      o_decode.select[WIN_COEF] = 1'b1;
      o_decode.offset = i_addr;
    end else if (TARGETS > 0 && i_addr == REG_TARGET_EN) begin
      o_decode.window = 1'b1;
      o_decode.select[WIN_SIG] = 1'b1;
      o_decode.offset = SIG_WIN_TARGET_EN;
    end else if (TARGETS > 0 && i_addr >= MF_BASE && i_addr < MF_END) begin
      o_decode.local_reg = 1'b1;
    end else if (TARGETS > 0 && in_range(i_addr, SIG_BASE, SIG_WORDS)) begin
      o_decode.window = 1'b1;
      o_decode.select[WIN_SIG] = 1'b1;
      o_decode.offset = i_addr - SIG_BASE;
    end else if (i_addr < LOG_BASE) begin
      o_decode.local_reg = 1'b1;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Windows sized by the build must not reach the next window
  initial begin
    assert (int'(BANDMAP_BASE) + 4 * DET_BANDS <= int'(MASK_BASE))
    else $fatal(1, "ino_regs_decode: band map window overlaps the mask window");
    assert (int'(MASK_BASE) + 4 * MASK_WORDS <= int'(DIAG_BASE))
    else $fatal(1, "ino_regs_decode: mask window overlaps the diagnostic window");
    assert (int'(MU_BASE) + 4 * DET_BANDS <= int'(W_BASE))
    else $fatal(1, "ino_regs_decode: mu window overlaps the W window");
    assert (int'(W_BASE) + 4 * TRI <= 2 ** AXIL_ADDR_W)
    else $fatal(1, "ino_regs_decode: W window passes the end of the map");
    assert (int'(SIG_BASE) + 4 * SIG_WORDS <= int'(MU_BASE))
    else $fatal(1, "ino_regs_decode: signature window overlaps the mu window");
    assert (4 * SIG_WORDS <= int'(SIG_WIN_TARGET_EN))
    else $fatal(1, "ino_regs_decode: signature words reach TARGET_EN in the window");
  end

  // Segment status words
  initial begin
    assert (SEGMENTS >= 1 && SEGMENTS <= MAX_SEGMENTS)
    else $fatal(1, "ino_regs_decode: SEGMENTS out of range");
    assert (TARGETS >= 0 && TARGETS <= MAX_TARGETS)
    else $fatal(1, "ino_regs_decode: TARGETS out of range");
  end
`endif

endmodule
