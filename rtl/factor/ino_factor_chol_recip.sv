// ============================================================================
// ino_factor_chol_recip.sv : pivot normalization, Newton steps and row scale
// ============================================================================

module ino_factor_chol_recip
  import ino_factor_pkg::*;
#(
    parameter int NEWTON_PRODUCTS = 6
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_flush,
    // exact sum N
    input  logic signed [ FACC_W-1:0] i_n,
    input  logic                      i_n_valid,
    input  logic                      i_n_pivot,
    // Newton products
    input  logic signed [FPROD_W-1:0] i_mul_p,
    input  logic                      i_newton,
    input  logic        [        2:0] i_step,
    output logic                      o_newton_go,
    output logic signed [ FMUL_W-1:0] o_newton_a,
    output logic signed [ FMUL_W-1:0] o_newton_b,
    output logic        [        2:0] o_newton_step,
    // column and row results
    output logic                      o_fail,
    output logic signed [    G_W-1:0] o_g,
    output logic        [ WORK_W-1:0] o_r,
    output logic signed [ FMUL_W-1:0] o_nm,
    output logic                      o_nm_over
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  // P is below Am_jj x 2^30 < 2^61, so its leading one sits in the low 61 bits
  localparam int PIVOT_W = WORK_W - 1 + AM_FRAC;
  localparam int GROUP_W = 8;
  localparam int GROUPS = (PIVOT_W + GROUP_W - 1) / GROUP_W;
  localparam int GROUP_IDX_W = $clog2(GROUPS);
  localparam int GROUP_POS_W = $clog2(GROUP_W);
  localparam int LEAD_W = GROUP_IDX_W + GROUP_POS_W;
  localparam int HALF_W = LEAD_W - 1;
  localparam int PN_W = 32;
  localparam int PN_FRAC = 32;
  localparam int SEED_IDX_W = 8;
  localparam int SEED_FRAC = 16;

  // The column shift half = floor(lead / 2) gives h = 2 half - 30 and
  // g = half - 14. Padding N by three bits turns N >> (g + 11) into a plain
  // right shift by half, because g + 11 is never below -3.
  localparam int G_OFFSET = AM_FRAC / 2 - 1;
  localparam int NM_LEFT = G_OFFSET - NM_BIAS;
  localparam int NM_FULL_W = FACC_W + NM_LEFT;

  localparam int Y_SHIFT = R_FRAC + 1;

  localparam logic signed [FMUL_W-1:0] NEWTON_THREE = FMUL_W'(3) <<< R_FRAC;

  // ==========================================================================
  // Pivot normalization
  // ==========================================================================
  localparam int PIVOT_PAD_W = GROUPS * GROUP_W;

  logic        [PIVOT_PAD_W-1:0] pivot_pad;
  logic        [     GROUPS-1:0] group_any;
  logic        [GROUP_POS_W-1:0] group_pos     [GROUPS];
  logic        [     GROUPS-1:0] group_any_r;
  logic        [GROUP_POS_W-1:0] group_pos_r   [GROUPS];
  logic        [    PIVOT_W-1:0] pivot_a_r;
  logic                          norm_a_go_r;
  logic                          norm_a_fail_r;
  logic        [GROUP_IDX_W-1:0] lead_group;
  logic        [     HALF_W-1:0] half;
  logic        [    PIVOT_W-1:0] pivot_b_r;
  logic        [     HALF_W-1:0] half_r;
  logic                          norm_b_go_r;
  logic        [       PN_W-1:0] pivot_scaled;
  logic                          norm_c_go_r;
  logic        [     SEED_W-1:0] seed;
  logic signed [        G_W-1:0] g_r;
  logic        [       PN_W-1:0] pn_r;
  logic        [     SEED_W-1:0] seed_r;
  logic                          seed_go_r;

  assign pivot_pad = PIVOT_PAD_W'(i_n[PIVOT_W-1:0]);
  assign o_fail    = norm_a_go_r && norm_a_fail_r;

  // Leading one within each byte
  always_comb begin
    for (int grp = 0; grp < GROUPS; grp++) begin
      group_any[grp] = |pivot_pad[grp*GROUP_W+:GROUP_W];
      group_pos[grp] = '0;
      for (int bit_idx = 0; bit_idx < GROUP_W; bit_idx++) begin
        if (pivot_pad[grp*GROUP_W+bit_idx]) begin
          group_pos[grp] = GROUP_POS_W'(bit_idx);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_n_valid && i_n_pivot) begin
      group_any_r   <= group_any;
      group_pos_r   <= group_pos;
      pivot_a_r     <= i_n[PIVOT_W-1:0];
      norm_a_fail_r <= i_n[FACC_W-1] || !(|group_any);
    end
  end

  // Leading byte, then the column shift
  always_comb begin
    lead_group = '0;
    for (int grp = 0; grp < GROUPS; grp++) begin
      if (group_any_r[grp]) begin
        lead_group = GROUP_IDX_W'(grp);
      end
    end
    half = {lead_group, group_pos_r[lead_group][GROUP_POS_W-1:1]};
  end

  always_ff @(posedge i_clk) begin
    if (norm_a_go_r) begin
      pivot_b_r <= pivot_a_r;
      half_r    <= half;
      g_r       <= G_W'(half) - G_W'(G_OFFSET);
    end
  end

  // Pn = P >> h, with h = 2 half - 30 taken as one right shift
  assign pivot_scaled = PN_W'({pivot_b_r, AM_FRAC'(0)} >> {half_r, 1'b0});

  always_ff @(posedge i_clk) begin
    if (norm_b_go_r) begin
      pn_r <= pivot_scaled;
    end
  end

  ino_factor_seed u_seed (
      .i_index(pn_r[PN_W-1-:SEED_IDX_W]),
      .o_seed (seed)
  );

  always_ff @(posedge i_clk) begin
    if (norm_c_go_r) begin
      seed_r <= seed;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      norm_a_go_r <= 1'b0;
      norm_b_go_r <= 1'b0;
      norm_c_go_r <= 1'b0;
      seed_go_r   <= 1'b0;
    end else begin
      norm_a_go_r <= i_n_valid && i_n_pivot;
      norm_b_go_r <= norm_a_go_r;
      norm_c_go_r <= norm_b_go_r;
      seed_go_r   <= norm_c_go_r;
    end
  end

  // ==========================================================================
  // Newton steps
  // ==========================================================================
  logic signed [FMUL_W-1:0] y_r;
  logic signed [FMUL_W-1:0] y_seed;
  logic signed [FMUL_W-1:0] y_next;
  logic signed [FMUL_W-1:0] q_next;
  logic signed [FMUL_W-1:0] e_next;
  logic        [WORK_W-1:0] r_r;

  assign y_seed = FMUL_W'(seed_r) <<< (R_FRAC - SEED_FRAC);
  assign q_next = FMUL_W'(i_mul_p >>> R_FRAC);
  assign e_next = NEWTON_THREE - FMUL_W'(i_mul_p >>> PN_FRAC);
  assign y_next = FMUL_W'(i_mul_p >>> Y_SHIFT);

  assign o_newton_go = seed_go_r || (i_newton && (i_step != 3'(NEWTON_PRODUCTS - 1)));

  // The seed goes first, then each product sets the operands of the next
  always_comb begin
    if (seed_go_r) begin
      o_newton_a    = y_seed;
      o_newton_b    = y_seed;
      o_newton_step = 3'd0;
    end else begin
      o_newton_step = i_step + 1'b1;
      unique case (i_step)
        3'd0, 3'd3: begin
          o_newton_a = FMUL_W'(pn_r);
          o_newton_b = q_next;
        end
        3'd1, 3'd4: begin
          o_newton_a = y_r;
          o_newton_b = e_next;
        end
        default: begin
          o_newton_a = y_next;
          o_newton_b = y_next;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (seed_go_r) begin
      y_r <= y_seed;
    end else if (i_newton && (i_step == 3'd2)) begin
      y_r <= y_next;
    end
    if (i_newton && (i_step == 3'(NEWTON_PRODUCTS - 1))) begin
      r_r <= WORK_W'(i_mul_p >>> Y_SHIFT);
    end
  end

  // ==========================================================================
  // Row scale factor
  // ==========================================================================
  logic signed [     NM_FULL_W-1:0] nm_full;
  logic signed [        FMUL_W-1:0] nm_r;
  logic        [NM_FULL_W-FMUL_W:0] nm_head_r;

  // Nm = N >> (g + 11) on the padded N
  assign nm_full = $signed({i_n, NM_LEFT'(0)}) >>> half_r;

  // Nm keeps the bits above the operand, to tell whether it fits.
  always_ff @(posedge i_clk) begin
    if (i_n_valid && !i_n_pivot) begin
      nm_r      <= FMUL_W'(nm_full);
      nm_head_r <= nm_full[NM_FULL_W-1:FMUL_W-1];
    end
  end

  assign o_nm      = nm_r;
  assign o_nm_over = !fits_signed(FIT_MAX_W'(nm_head_r), NM_FULL_W - FMUL_W + 1, 1);
  assign o_g       = g_r;
  assign o_r       = r_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (NEWTON_PRODUCTS != 6) begin : g_bad_newton
    $error("the Newton operands are written for six products, not %0d", NEWTON_PRODUCTS);
  end
  if (NM_FULL_W > FIT_MAX_W) begin : g_fit_wide
    $error("ino_factor_chol_recip: Nm wider than fits_signed takes");
  end

`ifndef SYNTHESIS
  logic [FPROD_W-1:0] r_full;

  assign r_full = FPROD_W'(i_mul_p >>> Y_SHIFT);

  a_r_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_newton && (i_step == 3'(NEWTON_PRODUCTS - 1))
        |-> (r_full >= FPROD_W'(1 << R_FRAC)) && (r_full < FPROD_W'(1) << (R_FRAC + 1)));

  a_newton_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_newton |-> int'(i_step) < NEWTON_PRODUCTS);
`endif

endmodule
