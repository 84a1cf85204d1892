// ============================================================================
// ino_tmr_reg.sv : triplicated register with majority vote and refresh
// ============================================================================

// Upset injection in simulation: <instance>.u_copy_0.q_r (also _1, _2)
module ino_tmr_reg #(
    parameter int               WIDTH       = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_en,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);

  logic [WIDTH-1:0] copy_0;
  logic [WIDTH-1:0] copy_1;
  logic [WIDTH-1:0] copy_2;
  logic [WIDTH-1:0] vote;
  logic [WIDTH-1:0] load;

  // ==========================================================================
  // Vote and refresh
  // ==========================================================================
  assign vote = (copy_0 & copy_1) | (copy_0 & copy_2) | (copy_1 & copy_2);
  assign load = i_en ? i_d : vote;
  assign o_q  = vote;

  // ==========================================================================
  // Copies
  // ==========================================================================
  (* keep, keep_hierarchy = "yes" *)
  ino_tmr_copy #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_copy_0 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (load),
      .o_q    (copy_0)
  );

  (* keep, keep_hierarchy = "yes" *)
  ino_tmr_copy #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_copy_1 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (load),
      .o_q    (copy_1)
  );

  (* keep, keep_hierarchy = "yes" *)
  ino_tmr_copy #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_copy_2 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (load),
      .o_q    (copy_2)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Holds while at most one copy is upset at a time
  a_copies_agree_after_refresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ##1 ((copy_0 == copy_1) || (copy_0 == copy_2) || (copy_1 == copy_2)));

  // Output changes only by a load. The antecedents take the sampled reset,
  // because disable iff sees a reset released in the same time step as the
  // clock edge, which the copies do not.
  a_output_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !i_en |=> $stable(o_q));

  a_output_loads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && i_en |=> (o_q == $past(i_d)));

  // An upset copy is refreshed in the next cycle
  a_refresh_0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && (copy_0 != vote) |=> (copy_0 == $past(load)));

  a_refresh_1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && (copy_1 != vote) |=> (copy_1 == $past(load)));

  a_refresh_2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && (copy_2 != vote) |=> (copy_2 == $past(load)));
`endif

endmodule
