// ============================================================================
// ino_factor_form_mean.sv : radix-4 band mean divider
// ============================================================================

module ino_factor_form_mean
  import ino_pkg::*;
#(
    parameter  int N_W     = $clog2(MAX_BLOCK_LINES * MAX_PIXELS * MAX_WINDOW_BLOCKS + 1),
    localparam int SUM_W   = N_W + X_W,
    localparam int DIV_X_W = N_W + 2
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_load,
    input  logic               i_iterate,
    input  logic [  SUM_W-1:0] i_sum,
    input  logic [    N_W-1:0] i_n,
    input  logic [DIV_X_W-1:0] i_n_triple,
    output logic [   MU_W-1:0] o_quotient
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  // Carry-select split of each subtraction
  localparam int LOW_W = DIV_X_W / 2;
  localparam int HIGH_W = DIV_X_W - LOW_W;

  // ==========================================================================
  // Functions
  // ==========================================================================
  // {borrow, x - y}. Both high halves are formed at once and picked by the
  // borrow of the low half, to keep the ripple off the remainder loop.
  function automatic logic [DIV_X_W:0] subtract(input logic [DIV_X_W-1:0] x,
                                                input logic [DIV_X_W-1:0] y);
    logic [ LOW_W:0] low;
    logic [HIGH_W:0] high;
    logic [HIGH_W:0] high_borrow;
    low         = {1'b0, x[LOW_W-1:0]} - {1'b0, y[LOW_W-1:0]};
    high        = {1'b0, x[DIV_X_W-1:LOW_W]} - {1'b0, y[DIV_X_W-1:LOW_W]};
    high_borrow = {1'b0, x[DIV_X_W-1:LOW_W]} + {1'b1, ~y[DIV_X_W-1:LOW_W]};
    return {low[LOW_W] ? high_borrow : high, low[LOW_W-1:0]};
  endfunction

  // ==========================================================================
  // Divider
  // ==========================================================================
  logic [    N_W-1:0] div_rem_r;
  logic [   MU_W-1:0] div_dividend_r;
  logic [   MU_W-1:0] div_quotient_r;
  logic [DIV_X_W-1:0] div_x;
  logic [  DIV_X_W:0] div_diff_1;
  logic [  DIV_X_W:0] div_diff_2;
  logic [  DIV_X_W:0] div_diff_3;
  logic [        1:0] div_digit;
  logic [DIV_X_W-1:0] div_rem_nxt;

  // Restoring radix-4 step against n, 2n and 3n
  always_comb begin
    div_x       = {div_rem_r, div_dividend_r[MU_W-1-:2]};
    div_diff_1  = subtract(div_x, DIV_X_W'(i_n));
    div_diff_2  = subtract(div_x, DIV_X_W'({i_n, 1'b0}));
    div_diff_3  = subtract(div_x, i_n_triple);
    div_digit   = 2'd0;
    div_rem_nxt = div_x;
    if (!div_diff_3[DIV_X_W]) begin
      div_digit   = 2'd3;
      div_rem_nxt = div_diff_3[DIV_X_W-1:0];
    end else if (!div_diff_2[DIV_X_W]) begin
      div_digit   = 2'd2;
      div_rem_nxt = div_diff_2[DIV_X_W-1:0];
    end else if (!div_diff_1[DIV_X_W]) begin
      div_digit   = 2'd1;
      div_rem_nxt = div_diff_1[DIV_X_W-1:0];
    end
  end

  // The quotient has MU_W bits because s_j < 2^16 n, so the remainder
  // starts from s_j >> 16
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      div_rem_r      <= i_sum[SUM_W-1:MU_FRAC];
      div_dividend_r <= {i_sum[MU_FRAC-1:0], MU_FRAC'(0)};
      div_quotient_r <= '0;
    end else if (i_iterate) begin
      div_rem_r      <= div_rem_nxt[N_W-1:0];
      div_dividend_r <= div_dividend_r << 2;
      div_quotient_r <= {div_quotient_r[MU_W-3:0], div_digit};
    end
  end

  assign o_quotient = div_quotient_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (SUM_W - MU_FRAC != N_W || MU_W != 2 * MU_FRAC) begin : g_bad_formats
    $error("sum and mean formats do not fit the divider");
  end

`ifndef SYNTHESIS
  // Range faults, taken by the pass check of ino_factor_form
  logic check_over;

  assign check_over = (i_iterate && div_rem_nxt[DIV_X_W-1:N_W] != '0)
                   || (i_load && i_sum[SUM_W-1:MU_FRAC] >= i_n);

  a_one_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_load && i_iterate));
`endif

endmodule
