// ============================================================================
// ino_score_lane_exp_rule.sv : score lane fed one W exponent per slot
// ============================================================================

module ino_score_lane_exp_rule
  import ino_pkg::*;
  import ino_score_pkg::*;
#(
  parameter int DET_BANDS = 8
) (
  input  logic                                        i_clk,
  input  logic                                        i_rst_n,
  input  score_ctl_t                                  i_ctl,
  input  score_w_t                                    i_w,
  input  score_feed_common_t                          i_feed,
  input  score_sample_t                               i_sample,
  output logic                                        o_d_valid,
  output logic               [      D_W-1:0]          o_d,
  output pix_status_t                                 o_stat,
  output logic                                        o_no_stats,
  output logic                                        o_pix,
  output logic               [DET_BANDS-1:0][X_W-1:0] o_x
);

  // ==========================================================================
  // Exponent rule
  // ==========================================================================
  // Word 0 of a slot brings the slot's exponent and every later word of the
  // slot repeats it. The first flag comes only with a valid word, as the
  // engine's W chain gives it.
  score_w_t               w_ruled;
  logic signed [WE_W-1:0] slot_exp_r;

  always_comb begin
    w_ruled       = i_w;
    w_ruled.first = i_w.valid & i_w.first;
    if (i_w.valid && !i_w.first) begin
      w_ruled.exp = slot_exp_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_exp_r <= '0;
    end else if (w_ruled.first) begin
      slot_exp_r <= i_w.exp;
    end
  end

  // ==========================================================================
  // Lane
  // ==========================================================================
  ino_score_lane #(
    .DET_BANDS(DET_BANDS)
  ) u_lane (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_ctl     (i_ctl),
    .i_w       (w_ruled),
    .i_feed    (i_feed),
    .i_sample  (i_sample),
    .o_d_valid (o_d_valid),
    .o_d       (o_d),
    .o_stat    (o_stat),
    .o_no_stats(o_no_stats),
    .o_pix     (o_pix),
    .o_x       (o_x)
  );

endmodule
