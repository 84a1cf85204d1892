// ============================================================================
// ino_scrub_walker.sv : sweep address counter with wrap
// ============================================================================

module ino_scrub_walker #(
    parameter int WORDS  = 256,
    parameter int ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_step,
    input  logic [ADDR_W-1:0] i_last,
    output logic [ADDR_W-1:0] o_addr
);

  logic [ADDR_W-1:0] addr_r;
  logic [ADDR_W-1:0] addr_nxt;

  // ==========================================================================
  // Address
  // ==========================================================================
  // The last word can drop below the address between two steps. The address
  // then wraps in the next cycle without a read, so the sweep never reads a
  // word past the new last one. A step in the cycle of the change itself
  // still reads the old address.
  always_comb begin
    addr_nxt = addr_r;
    if (i_step) begin
      addr_nxt = (addr_r >= i_last) ? '0 : addr_r + 1'b1;
    end else if (addr_r > i_last) begin
      addr_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_r <= '0;
    end else begin
      addr_r <= addr_nxt;
    end
  end

  assign o_addr = addr_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(addr_r) < WORDS);

  a_last_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(i_last) < WORDS);
`endif

endmodule
