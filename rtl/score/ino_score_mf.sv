// ============================================================================
// ino_score_mf.sv : matched-filter products of one score lane
// ============================================================================

module ino_score_mf
  import ino_pkg::*;
  import ino_score_pkg::*;
#(
  parameter int TARGETS = 4
) (
  input  logic                                      i_clk,
  input  logic                                      i_rst_n,
  input  logic                                      i_hand_over,
  input  logic                                      i_w_first,
  input  logic                                      i_load_valid,
  input  logic                                      i_load_first,
  input  logic                                      i_load_last,
  input  logic                                      i_mu_ok,
  input  logic            [    X_W-1:0]             i_x,
  input  logic                                      i_pix,
  input  logic            [TARGETS-1:0][  VM_W-1:0] i_coef,
  input  score_mf_const_t                           i_const,
  input  logic            [TARGETS-1:0]             i_half_mask,
  input  logic            [TARGETS-1:0][  EV_W-1:0] i_half_ev,
  output logic            [TARGETS-1:0][MF_F_W-1:0] o_f,
  output logic            [TARGETS-1:0]             o_mask,
  output logic            [TARGETS-1:0][  EV_W-1:0] o_ev
);

  // ==========================================================================
  // Types and functions
  // ==========================================================================
  typedef struct packed {
    logic [MF_ROW_W-1:0] save;
    logic [MF_ROW_W-1:0] carry;
  } mf_rows_t;

  typedef struct packed {
    logic [MF_F_W-1:0] save;
    logic [MF_F_W-1:0] carry;
  } mf_wide_t;

  // Low chunk resolved
  typedef struct packed {
    logic [MF_F_W-MF_CHUNK_W-1:0] save;
    logic [MF_F_W-MF_CHUNK_W-1:0] carry;
    logic                         cin;
    logic [   MF_CHUNK_W-1:0]     low;
  } mf_low_t;

  // Two chunks resolved
  typedef struct packed {
    logic [MF_F_W-MF_MID_W-1:0] save;
    logic [MF_F_W-MF_MID_W-1:0] carry;
    logic                       cin;
    logic [     MF_MID_W-1:0]   low;
  } mf_mid_t;

  function automatic mf_rows_t acc_step(input mf_rows_t acc, input logic [MF_ROW_W-1:0] term);
    mf_rows_t sum;
    sum.save  = acc.save ^ acc.carry ^ term;
    sum.carry = ((acc.save & acc.carry) | (acc.save & term) | (acc.carry & term)) << 1;
    return sum;
  endfunction

  // 2^16 acc - c as 2^16 (save + carry) + ~c + 1, the +1 in the free carry
  // bit 0
  function automatic mf_wide_t fold_constant(input mf_rows_t acc,
                                             input logic [MF_CONST_W-1:0] value);
    logic [MF_F_W-1:0] a;
    logic [MF_F_W-1:0] b;
    logic [MF_F_W-1:0] c;
    mf_wide_t          sum;
    a         = {acc.save, {MU_FRAC{1'b0}}};
    b         = {acc.carry, {MU_FRAC{1'b0}}};
    c         = ~MF_F_W'(value);
    sum.save  = a ^ b ^ c;
    sum.carry = (((a & b) | (a & c) | (b & c)) << 1) | MF_F_W'(1);
    return sum;
  endfunction

  function automatic mf_low_t resolve_low(input mf_wide_t x);
    mf_low_t             part;
    logic [MF_CHUNK_W:0] sum;
    sum        = {1'b0, x.save[MF_CHUNK_W-1:0]} + {1'b0, x.carry[MF_CHUNK_W-1:0]};
    part.low   = sum[MF_CHUNK_W-1:0];
    part.cin   = sum[MF_CHUNK_W];
    part.save  = x.save[MF_F_W-1:MF_CHUNK_W];
    part.carry = x.carry[MF_F_W-1:MF_CHUNK_W];
    return part;
  endfunction

  function automatic mf_mid_t resolve_mid(input mf_low_t x);
    mf_mid_t             part;
    logic [MF_CHUNK_W:0] sum;
    sum = {1'b0, x.save[MF_CHUNK_W-1:0]} + {1'b0, x.carry[MF_CHUNK_W-1:0]}
        + (MF_CHUNK_W + 1)'(x.cin);
    part.low   = {sum[MF_CHUNK_W-1:0], x.low};
    part.cin   = sum[MF_CHUNK_W];
    part.save  = x.save[MF_F_W-MF_CHUNK_W-1:MF_CHUNK_W];
    part.carry = x.carry[MF_F_W-MF_CHUNK_W-1:MF_CHUNK_W];
    return part;
  endfunction

  // ==========================================================================
  // Operands
  // ==========================================================================
  logic                         op_valid_r;
  logic                         op_first_r;
  logic                         op_last_r;
  logic                         op_mu_ok_r;
  logic                         op_pix_r;
  logic [    X_W-1:0]           op_x_r;
  logic [TARGETS-1:0][VM_W-1:0] op_coef_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r <= 1'b0;
    end else begin
      op_valid_r <= i_load_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load_valid) begin
      op_first_r <= i_load_first;
      op_last_r  <= i_load_last;
      op_mu_ok_r <= i_mu_ok;
      op_pix_r   <= i_pix;
      op_x_r     <= i_x;
      op_coef_r  <= i_coef;
    end
  end

  // ==========================================================================
  // Read status of the pixel
  // ==========================================================================
  // Every mu word and constant word of the pixel must come back good. The
  // constants arrive after the first band, so the first band clears.
  logic bad_r;
  logic pix_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bad_r <= 1'b0;
      pix_r <= 1'b0;
    end else begin
      bad_r <= ((op_valid_r && op_first_r) ? 1'b0 : bad_r)
             | (op_valid_r && !op_mu_ok_r)
             | (i_const.valid && !i_const.ok);
      if (i_hand_over) begin
        pix_r <= 1'b0;
      end
      if (op_valid_r && op_last_r) begin
        pix_r <= op_pix_r;
      end
    end
  end

  // ==========================================================================
  // Products, x_b x vm_kb
  // ==========================================================================
  logic [MUL_LAT:1] prod_valid_r;
  logic [MUL_LAT:1] prod_first_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_valid_r <= '0;
      prod_first_r <= '0;
    end else begin
      prod_valid_r <= {prod_valid_r[MUL_LAT-1:1], op_valid_r};
      prod_first_r <= {prod_first_r[MUL_LAT-1:1], op_valid_r && op_first_r};
    end
  end

  logic [MF_PROD_W-1:0] prod[TARGETS];

  for (genvar k = 0; k < TARGETS; k++) begin : g_mul
    ino_mul #(
      .A_W    (X_W + 1),
      .B_W    (VM_W),
      .SIGNED (1),
      .LATENCY(MUL_LAT)
    ) u_mul (
      .i_clk(i_clk),
      .i_a  ({1'b0, op_x_r}),
      .i_b  (op_coef_r[k]),
      .o_p  (prod[k])
    );
  end

  // ==========================================================================
  // Accumulate, then F = 2^16 acc - c
  // ==========================================================================
  // The sum stays in carry-save rows, which the constant stage folds in
  // before three carry-propagate stages of a chunk each. These stages run
  // freely, and the hand-over takes F once the last product and constant
  // have settled.
  mf_rows_t                              acc_r  [TARGETS];
  logic     [MF_CONST_W-1:0]             const_r[TARGETS];
  mf_wide_t                              fold_r [TARGETS];
  mf_low_t                               low_r  [TARGETS];
  mf_mid_t                               mid_r  [TARGETS];
  logic     [   TARGETS-1:0][MF_F_W-1:0] f_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < TARGETS; k++) begin
      if (prod_valid_r[MUL_LAT]) begin
        acc_r[k] <= acc_step(prod_first_r[MUL_LAT] ? '0 : acc_r[k],
                             MF_ROW_W'($signed(prod[k])));
      end
      if (i_const.valid && (i_const.target == TARGET_W'(k))) begin
        const_r[k] <= i_const.value;
      end
      fold_r[k] <= fold_constant(acc_r[k], const_r[k]);
      low_r[k]  <= resolve_low(fold_r[k]);
      mid_r[k]  <= resolve_mid(low_r[k]);
      f_r[k]    <= {mid_r[k].save + mid_r[k].carry + (MF_F_W - MF_MID_W)'(mid_r[k].cin),
                    mid_r[k].low};
    end
  end

  // ==========================================================================
  // Target mask and exponents of the half, taken with W word 0
  // ==========================================================================
  logic [TARGETS-1:0]           half_mask_r;
  logic [TARGETS-1:0][EV_W-1:0] half_ev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_mask_r <= '0;
      half_ev_r   <= '0;
    end else if (i_w_first) begin
      half_mask_r <= i_half_mask;
      half_ev_r   <= i_half_ev;
    end
  end

  // ==========================================================================
  // Hand-over, F waits with the pixel until its d
  // ==========================================================================
  // The take flag is held in one copy per target, each driving the select
  // of one F word. Its inputs settle four cycles before the hand-over, so a
  // copy a cycle old is still exact.
  (* keep *) logic [TARGETS-1:0]             take_r;
  logic            [TARGETS-1:0][MF_F_W-1:0] f_act_r;
  logic            [TARGETS-1:0]             mask_act_r;
  logic            [TARGETS-1:0][  EV_W-1:0] ev_act_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_r <= '0;
    end else begin
      take_r <= {TARGETS{pix_r && !bad_r}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_hand_over) begin
      for (int k = 0; k < TARGETS; k++) begin
        f_act_r[k] <= take_r[k] ? f_r[k] : '0;
      end
      o_f <= f_act_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_act_r <= '0;
      ev_act_r   <= '0;
      o_mask     <= '0;
      o_ev       <= '0;
    end else if (i_hand_over) begin
      mask_act_r <= half_mask_r & take_r;
      ev_act_r   <= half_ev_r;
      o_mask     <= mask_act_r;
      o_ev       <= ev_act_r;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (MF_ROW_W < MF_ACC_W) begin : g_rows_short
    $error("accumulator rows of %0d bits cannot hold acc", MF_ROW_W);
  end

`ifndef SYNTHESIS
  localparam int SETTLE = 4;

  logic [TARGET_W:0] const_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      const_count_r <= '0;
    end else if (op_valid_r && op_first_r) begin
      const_count_r <= (TARGET_W + 1)'(i_const.valid);
    end else if (i_const.valid) begin
      const_count_r <= const_count_r + 1'b1;
    end
  end

  // Constants come in target order, after the first band of the pixel
  a_const_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_const.valid |-> !(op_valid_r && op_first_r)
                      && ({1'b0, i_const.target} == const_count_r)
                      && ({1'b0, i_const.target} < (TARGET_W + 1)'(TARGETS)));

  // F has settled from the last product and the last constant when the
  // hand-over takes it, and every constant of a loaded pixel came
  a_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n [*SETTLE] ##1 i_hand_over
    |-> !$past(prod_valid_r[MUL_LAT], 1) && !$past(prod_valid_r[MUL_LAT], 2)
                    && !$past(prod_valid_r[MUL_LAT], 3) && !$past(prod_valid_r[MUL_LAT], SETTLE)
                    && !$past(i_const.valid, 1) && !$past(i_const.valid, 2)
                    && !$past(i_const.valid, 3) && !$past(i_const.valid, SETTLE));

  a_const_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_hand_over && pix_r |-> const_count_r == (TARGET_W + 1)'(TARGETS));

  a_take_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_hand_over |-> take_r == {TARGETS{pix_r && !bad_r}});
`endif

endmodule
