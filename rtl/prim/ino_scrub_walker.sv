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
    output logic [ADDR_W-1:0] o_addr
);

  localparam logic [ADDR_W-1:0] LAST = ADDR_W'(WORDS - 1);

  logic [ADDR_W-1:0] addr_r;
  logic [ADDR_W-1:0] addr_nxt;

  // ==========================================================================
  // Address
  // ==========================================================================
  always_comb begin
    addr_nxt = addr_r;
    if (i_step) begin
      addr_nxt = (addr_r == LAST) ? '0 : addr_r + 1'b1;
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
`endif

endmodule
