// ============================================================================
// tmr_formal.sv : proof harness, single upsets in a triplicated register
// ============================================================================

module tmr_formal #(
    parameter int              WIDTH       = 3,
    parameter logic [WIDTH-1:0] RESET_VALUE = 3'b101
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_en,
    input logic [WIDTH-1:0] i_d,
    input logic [      1:0] i_upset_copy
);

  localparam logic [1:0] NO_UPSET = 2'd3;

  logic [WIDTH-1:0] q;

  ino_tmr_reg #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_en),
      .i_d    (i_d),
      .o_q    (q)
  );

  // ==========================================================================
  // Upsets
  // ==========================================================================
  // The script cuts the D input of every copy. Each copy takes the load of
  // the register except in a cycle where it is the chosen victim, when it
  // takes any value. At most one copy is upset in a cycle, but the victim
  // may change from cycle to cycle and upsets may come in every cycle.
  always_comb begin
    assume (u_reg.u_copy_0.i_d == u_reg.load || i_upset_copy == 2'd0);
    assume (u_reg.u_copy_1.i_d == u_reg.load || i_upset_copy == 2'd1);
    assume (u_reg.u_copy_2.i_d == u_reg.load || i_upset_copy == 2'd2);
  end

  // ==========================================================================
  // Reference register
  // ==========================================================================
  logic             first_r = 1'b1;
  logic [      1:0] upset_r = NO_UPSET;
  logic [WIDTH-1:0] ref_r;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    upset_r <= i_rst_n ? i_upset_copy : NO_UPSET;
    if (!i_rst_n) begin
      ref_r <= RESET_VALUE;
    end else if (i_en) begin
      ref_r <= i_d;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // Reset is free after the first cycle. A copy upset in the last cycle is
  // the only one that may differ from the reference, and it holds the
  // reference value again one cycle later unless it is hit once more.
  always_comb begin
    assume (!first_r || !i_rst_n);
    if (!first_r) begin
      assert (q == ref_r);
      assert (upset_r == 2'd0 || u_reg.u_copy_0.q_r == ref_r);
      assert (upset_r == 2'd1 || u_reg.u_copy_1.q_r == ref_r);
      assert (upset_r == 2'd2 || u_reg.u_copy_2.q_r == ref_r);
    end
  end

  // Upsets reach the copies
  always_comb begin
    if (!first_r) begin
      cover (i_rst_n && upset_r == 2'd1 && u_reg.u_copy_1.q_r != ref_r && !i_en);
      cover (i_rst_n && upset_r == 2'd2 && u_reg.u_copy_2.q_r != ref_r && i_en);
    end
  end

endmodule
