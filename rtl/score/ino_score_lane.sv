// ============================================================================
// ino_score_lane.sv : one score lane, y = W(x - mu) and d = |y|^2
// ============================================================================

module ino_score_lane
  import ino_pkg::*;
  import ino_score_pkg::*;
#(
  parameter int DET_BANDS = 64
) (
  input  logic                                        i_clk,
  input  logic                                        i_rst_n,
  input  score_ctl_t                                  i_ctl,
  input  score_w_t                                    i_w,
  input  logic signed        [     WE_W-1:0]          i_w_exp,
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
  // Constants
  // ==========================================================================
  localparam int NORM_CYCLES = DET_BANDS / WORD_ENTRIES;
  localparam int BAND_W      = $clog2(DET_BANDS);
  localparam int MAG_W       = Z_W - 1;
  localparam int TERM_W      = D_W;
  localparam int GROUP_W     = TERM_W + 2;
  localparam int TOTAL_W     = GROUP_W + $clog2(NORM_CYCLES);
  localparam int AMOUNT_W    = $clog2(TERM_W + 1);

  // Norm flag pipeline, stages counted from the ym operand load
  localparam int NP_SCALE = MUL_LAT + 1;
  localparam int NP_PAIR  = NP_SCALE + 1;
  localparam int NP_GROUP = NP_SCALE + 2;
  localparam int NP_TOTAL = NP_SCALE + 3;
  localparam int NP_SAT   = NP_SCALE + 4;
  localparam int NP_OUT   = NP_SCALE + 5;

  localparam logic [TERM_W-1:0] TERM_MAX = '1;

  // ==========================================================================
  // Functions
  // ==========================================================================
  // Pixel shift s = max(0, bitlen(max |z|) - 24)
  function automatic logic [S_W-1:0] pixel_shift(input logic [MAG_W-1:0] mag);
    logic [S_W-1:0] shift;
    shift = '0;
    for (int i = ZM_W - 1; i < MAG_W; i++) begin
      if (mag[i]) begin
        shift = S_W'(i - ZM_W + 2);
      end
    end
    return shift;
  endfunction

  // Row shift t = max(0, bitlen(|acc|) - 24), top two bits of mag are zero
  function automatic logic [T_W-1:0] row_shift(input logic [ACC_W-1:0] mag);
    logic [T_W-1:0] shift;
    shift = '0;
    for (int i = YM_W - 1; i < ACC_W - 2; i++) begin
      if (mag[i]) begin
        shift = T_W'(i - YM_W + 2);
      end
    end
    return shift;
  endfunction

  // ym^2 scaled by 2^e, left with saturation or right with floor. The
  // direction, range and amount of the shift come decoded from e.
  function automatic logic [TERM_W-1:0] scale_square(input logic [SQ_W-1:0] sq,
                                                     input logic left, input logic over,
                                                     input logic [AMOUNT_W-1:0] amount);
    logic [SQ_W+TERM_W-1:0] wide;
    logic [     TERM_W-1:0] term;
    if (left) begin
      if (over) begin
        term = (sq != '0) ? TERM_MAX : '0;
      end else begin
        wide = {{TERM_W{1'b0}}, sq} << amount;
        term = (wide[SQ_W+TERM_W-1:TERM_W] != '0) ? TERM_MAX : wide[TERM_W-1:0];
      end
    end else begin
      if (over) begin
        term = '0;
      end else begin
        wide = {{TERM_W{1'b0}}, sq} >> amount;
        term = wide[TERM_W-1:0];
      end
    end
    return term;
  endfunction

  // ==========================================================================
  // Load, z = x * 2^16 - mu
  // ==========================================================================
  logic                       load_valid_r;
  logic                       load_first_r;
  logic                       load_last_r;
  logic          [BAND_W-1:0] load_band_r;
  logic signed   [   Z_W-1:0] load_z_r;
  logic                       load_mu_bad_r;
  score_sample_t              load_sample_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_valid_r <= 1'b0;
    end else begin
      load_valid_r <= i_feed.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_feed.valid) begin
      load_first_r  <= i_feed.first;
      load_last_r   <= i_feed.last;
      load_band_r   <= i_feed.band[BAND_W-1:0];
      load_z_r      <= $signed({1'b0, i_sample.x, {MU_FRAC{1'b0}}}) - $signed({1'b0, i_feed.mu});
      load_mu_bad_r <= !i_feed.mu_ok;
      load_sample_r <= i_sample;
    end
  end

  // Load buffers
  logic signed [  Z_W-1:0] z_load_r      [DET_BANDS];
  logic        [  X_W-1:0] x_load_r      [DET_BANDS];
  logic        [MAG_W-1:0] load_mag;
  logic        [MAG_W-1:0] mag_or_r;
  logic                    mu_bad_load_r;
  pix_status_t             stat_load_r;
  logic                    pix_load_r;

  assign load_mag = load_z_r[Z_W-1] ? MAG_W'(-load_z_r) : MAG_W'(load_z_r);

  always_ff @(posedge i_clk) begin
    if (load_valid_r) begin
      z_load_r[load_band_r] <= load_z_r;
      x_load_r[load_band_r] <= load_sample_r.x;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mag_or_r      <= '0;
      mu_bad_load_r <= 1'b0;
      stat_load_r   <= '0;
      pix_load_r    <= 1'b0;
    end else begin
      if (load_valid_r) begin
        mag_or_r      <= (load_first_r ? '0 : mag_or_r) | load_mag;
        mu_bad_load_r <= (load_first_r ? 1'b0 : mu_bad_load_r) | load_mu_bad_r;
      end
      if (i_ctl.hand_over) begin
        pix_load_r <= 1'b0;
      end
      if (load_valid_r && load_last_r) begin
        stat_load_r <= load_sample_r.stat;
        pix_load_r  <= load_sample_r.pix;
      end
    end
  end

  // ==========================================================================
  // Slot start, z and shift of the pixel to transform
  // ==========================================================================
  logic signed [Z_W-1:0] z_act_r      [DET_BANDS];
  logic        [S_W-1:0] s_act_r;
  logic        [S_W-1:0] s_norm_r;
  logic                  mu_bad_act_r;
  logic                  w_bad_r;
  logic                  bad_norm_r;

  always_ff @(posedge i_clk) begin
    if (i_ctl.start) begin
      z_act_r <= z_load_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s_act_r      <= '0;
      s_norm_r     <= '0;
      mu_bad_act_r <= 1'b0;
      w_bad_r      <= 1'b0;
      bad_norm_r   <= 1'b0;
    end else if (i_ctl.start) begin
      s_act_r      <= pixel_shift(mag_or_r);
      s_norm_r     <= s_act_r;
      mu_bad_act_r <= mu_bad_load_r;
      bad_norm_r   <= w_bad_r | mu_bad_act_r;
      w_bad_r      <= 1'b0;
    end else if (i_w.valid && !i_w.ok) begin
      w_bad_r <= 1'b1;
    end
  end

  // ==========================================================================
  // Operand select, zm = z >>> s
  // ==========================================================================
  logic signed [ ZM_W-1:0] sel_zm  [WORD_ENTRIES];
  logic signed [MUL_W-1:0] opa_r   [WORD_ENTRIES];
  logic signed [MUL_W-1:0] opb_r   [WORD_ENTRIES];
  logic        [  T_W-1:0] t_mul_r [WORD_ENTRIES];
  score_y_t                y_norm_r[   DET_BANDS];

  always_comb begin
    for (int n = 0; n < WORD_ENTRIES; n++) begin
      logic signed [Z_W-1:0] picked;
      picked    = ({1'b0, i_ctl.sel_col[n]} < (COL_W + 1)'(DET_BANDS))
                ? z_act_r[i_ctl.sel_col[n][BAND_W-1:0]]
                : '0;
      sel_zm[n] = ZM_W'(picked >>> s_act_r);
    end
  end

  // Both operands are registered, so nothing but wire sits in front of
  // the multipliers. W word u enters them at u + 1.
  always_ff @(posedge i_clk) begin
    for (int n = 0; n < WORD_ENTRIES; n++) begin
      if (i_ctl.norm) begin
        opa_r[n]   <= y_norm_r[n].ym;
        opb_r[n]   <= y_norm_r[n].ym;
        t_mul_r[n] <= y_norm_r[n].t;
      end else if (i_ctl.sel_valid) begin
        opa_r[n] <= sel_zm[n];
        opb_r[n] <= MUL_W'($signed(i_w.mant[n]));
      end
    end
  end

  // ==========================================================================
  // Multipliers, W x zm or ym x ym
  // ==========================================================================
  logic [  NP_OUT:1] norm_pipe_r;
  logic [NP_TOTAL:1] first_pipe_r;
  logic [PROD_W-1:0] prod         [WORD_ENTRIES];

  for (genvar n = 0; n < WORD_ENTRIES; n++) begin : g_mul
    ino_mul #(
      .A_W    (MUL_W),
      .B_W    (MUL_W),
      .SIGNED (1),
      .LATENCY(MUL_LAT)
    ) u_mul (
      .i_clk(i_clk),
      .i_a  (opa_r[n]),
      .i_b  (opb_r[n]),
      .o_p  (prod[n])
    );
  end

  // ==========================================================================
  // Row segments of a word
  // ==========================================================================
  // A word holds the tail of the open row (segment a), at most one whole row
  // (segment b, word 0 only) and the head of the next row (segment c).
  logic [WORD_ENTRIES-1:0] seg_a;
  logic [WORD_ENTRIES-1:0] seg_b;
  logic [WORD_ENTRIES-1:0] seg_c;
  logic                    seg_any;
  logic                    seg_two;

  always_comb begin
    logic [1:0] total;
    logic [1:0] ends_seen;
    total = '0;
    for (int n = 0; n < WORD_ENTRIES; n++) begin
      total = total + 2'(i_ctl.acc_end[n]);
    end
    ends_seen = '0;
    for (int n = 0; n < WORD_ENTRIES; n++) begin
      seg_a[n]  = i_ctl.acc_live[n] && (ends_seen == 2'd0);
      seg_b[n]  = i_ctl.acc_live[n] && (ends_seen == 2'd1) && (total == 2'd2);
      seg_c[n]  = i_ctl.acc_live[n] && (ends_seen == total) && (total != 2'd0);
      ends_seen = ends_seen + 2'(i_ctl.acc_end[n]);
    end
    seg_any = (total != 2'd0);
    seg_two = (total == 2'd2);
  end

  // The chain control also feeds the next lane, so the segment masks are
  // decoded into lane registers one cycle ahead of the products. These and
  // the pair flags are kept, because synthesis would otherwise merge them
  // with the equal registers of the next lane and restore the fan-out.
  (* keep *) logic [WORD_ENTRIES-1:0] take_a_r;
  (* keep *) logic [WORD_ENTRIES-1:0] take_b_r;
  (* keep *) logic [WORD_ENTRIES-1:0] take_c_r;
  (* keep *) logic                    acc_valid_r;
  (* keep *) logic                    acc_first_r;
  (* keep *) logic                    acc_any_r;
  (* keep *) logic                    acc_two_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_a_r    <= '0;
      take_b_r    <= '0;
      take_c_r    <= '0;
      acc_valid_r <= 1'b0;
      acc_first_r <= 1'b0;
      acc_any_r   <= 1'b0;
      acc_two_r   <= 1'b0;
    end else begin
      take_a_r    <= seg_a;
      take_b_r    <= seg_b;
      take_c_r    <= seg_c;
      acc_valid_r <= i_ctl.acc_valid;
      acc_first_r <= i_ctl.acc_first;
      acc_any_r   <= seg_any;
      acc_two_r   <= seg_two;
    end
  end

  function automatic logic signed [PAIR_W-1:0] pair_sum(input logic [PROD_W-1:0] lo,
                                                        input logic [PROD_W-1:0] hi,
                                                        input logic take_lo, input logic take_hi);
    logic signed [PAIR_W-1:0] lo_ext;
    logic signed [PAIR_W-1:0] hi_ext;
    lo_ext = take_lo ? PAIR_W'($signed(lo)) : '0;
    hi_ext = take_hi ? PAIR_W'($signed(hi)) : '0;
    return PAIR_W'(wide_add(ADD_W'(lo_ext), ADD_W'(hi_ext)));
  endfunction

  // ==========================================================================
  // Accumulate, pair sums then exact row sums
  // ==========================================================================
  logic signed [PAIR_W-1:0] sum_a_r      [2];
  logic signed [PAIR_W-1:0] sum_b_r      [2];
  logic signed [PAIR_W-1:0] sum_c_r      [2];
  (* keep *) logic          pair_valid_r;
  (* keep *) logic          pair_any_r;
  (* keep *) logic          pair_two_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_valid_r <= 1'b0;
      pair_any_r   <= 1'b0;
      pair_two_r   <= 1'b0;
    end else begin
      pair_valid_r <= acc_valid_r;
      pair_any_r   <= acc_any_r;
      pair_two_r   <= acc_two_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_valid_r) begin
      sum_a_r[0] <= pair_sum(prod[0], prod[1], take_a_r[0], take_a_r[1]);
      sum_a_r[1] <= pair_sum(prod[2], prod[3], take_a_r[2], take_a_r[3]);
      sum_b_r[0] <= pair_sum(prod[0], prod[1], take_b_r[0], take_b_r[1]);
      sum_b_r[1] <= pair_sum(prod[2], prod[3], take_b_r[2], take_b_r[3]);
      sum_c_r[0] <= pair_sum(prod[0], prod[1], take_c_r[0], take_c_r[1]);
      sum_c_r[1] <= pair_sum(prod[2], prod[3], take_c_r[2], take_c_r[3]);
    end
  end

  logic signed [ACC_W-1:0] acc_r;
  logic signed [ACC_W-1:0] close_sum;
  logic signed [ACC_W-1:0] inner_sum;
  logic signed [ACC_W-1:0] rest_sum;
  logic signed [ACC_W-1:0] close1_r;
  logic signed [ACC_W-1:0] close2_r;
  logic                    close1_valid_r;
  logic                    close2_valid_r;

  assign close_sum = ACC_W'(wide_add3(ADD_W'(acc_r), ADD_W'(sum_a_r[0]), ADD_W'(sum_a_r[1])));
  assign inner_sum = ACC_W'(wide_add(ADD_W'(sum_b_r[0]), ADD_W'(sum_b_r[1])));
  assign rest_sum  = ACC_W'(wide_add(ADD_W'(sum_c_r[0]), ADD_W'(sum_c_r[1])));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r          <= '0;
      close1_valid_r <= 1'b0;
      close2_valid_r <= 1'b0;
    end else begin
      // Word 0 starts from zero. The clear may drop the update of the word
      // ahead of it, which is the last word of a slot and leaves no open row.
      if (acc_first_r) begin
        acc_r <= '0;
      end else if (pair_valid_r) begin
        acc_r <= pair_any_r ? rest_sum : close_sum;
      end
      close1_valid_r <= pair_valid_r && pair_any_r;
      close2_valid_r <= pair_valid_r && pair_two_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pair_valid_r) begin
      close1_r <= close_sum;
      close2_r <= inner_sum;
    end
  end

  // ==========================================================================
  // Row rounding, ym = acc >>> t
  // ==========================================================================
  // Word 0 closes rows 0 and 1 together. The second row waits in held_r and
  // goes ahead of later rows, which arrive at most one per cycle.
  logic signed [ACC_W-1:0] held_r;
  logic                    held_valid_r;
  logic signed [ACC_W-1:0] round0_acc_r;
  logic                    round0_valid_r;
  logic signed [ACC_W-1:0] round1_acc_r;
  logic        [ACC_W-1:0] round1_mag_r;
  logic                    round1_valid_r;
  logic signed [ACC_W-1:0] round2_acc_r;
  logic        [  T_W-1:0] round2_t_r;
  logic                    round2_valid_r;
  logic signed [ YM_W-1:0] round2_ym;
  logic        [ACC_W-1:0] round0_flip;
  score_y_t                y_work_r       [DET_BANDS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r   <= 1'b0;
      round0_valid_r <= 1'b0;
      round1_valid_r <= 1'b0;
      round2_valid_r <= 1'b0;
    end else begin
      held_valid_r   <= held_valid_r ? close1_valid_r : close2_valid_r;
      round0_valid_r <= held_valid_r || close1_valid_r;
      round1_valid_r <= round0_valid_r;
      round2_valid_r <= round1_valid_r;
    end
  end

  // |acc| = (acc ^ sign) + sign
  assign round0_flip = round0_acc_r ^ {ACC_W{round0_acc_r[ACC_W-1]}};

  always_ff @(posedge i_clk) begin
    held_r       <= held_valid_r ? close1_r : close2_r;
    round0_acc_r <= held_valid_r ? held_r : close1_r;
    round1_acc_r <= round0_acc_r;
    round1_mag_r <= ACC_W'(wide_add(ADD_W'(round0_flip), ADD_W'(round0_acc_r[ACC_W-1])));
    round2_acc_r <= round1_acc_r;
    round2_t_r   <= row_shift(round1_mag_r);
  end

  assign round2_ym = YM_W'(round2_acc_r >>> round2_t_r);

  always_ff @(posedge i_clk) begin
    if (round2_valid_r) begin
      for (int i = 0; i < DET_BANDS - 1; i++) begin
        y_work_r[i] <= y_work_r[i+1];
      end
      y_work_r[DET_BANDS-1].ym <= round2_ym;
      y_work_r[DET_BANDS-1].t  <= round2_t_r;
    end
  end

  // ==========================================================================
  // Hand-over to the norm, x and status
  // ==========================================================================
  logic        [X_W-1:0] x_act_r    [DET_BANDS];
  logic        [X_W-1:0] x_out_r    [DET_BANDS];
  pix_status_t           stat_act_r;
  pix_status_t           stat_out_r;
  logic                  pix_act_r;
  logic                  pix_out_r;
  logic                  bad_out_r;

  always_ff @(posedge i_clk) begin
    if (i_ctl.hand_over) begin
      x_act_r <= x_load_r;
      x_out_r <= x_act_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_act_r <= '0;
      stat_out_r <= '0;
      pix_act_r  <= 1'b0;
      pix_out_r  <= 1'b0;
      bad_out_r  <= 1'b0;
    end else if (i_ctl.hand_over) begin
      stat_act_r <= stat_load_r;
      stat_out_r <= stat_act_r;
      pix_act_r  <= pix_load_r;
      pix_out_r  <= pix_act_r;
      bad_out_r  <= bad_norm_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ctl.hand_over) begin
      y_norm_r <= y_work_r;
    end else if (i_ctl.norm) begin
      for (int i = 0; i < DET_BANDS - WORD_ENTRIES; i++) begin
        y_norm_r[i] <= y_norm_r[i+WORD_ENTRIES];
      end
      for (int i = DET_BANDS - WORD_ENTRIES; i < DET_BANDS; i++) begin
        y_norm_r[i] <= '0;
      end
    end
  end

  // ==========================================================================
  // Norm, terms ym^2 * 2^e summed with saturation
  // ==========================================================================
  logic        [     T_W-1:0] t_mid_r       [MUL_LAT-1][WORD_ENTRIES];
  logic signed [     E_W-1:0] e_base;
  logic signed [     E_W-1:0] scale_e       [WORD_ENTRIES];
  logic        [     E_W-1:0] scale_mag     [WORD_ENTRIES];
  logic                       scale_left_r  [WORD_ENTRIES];
  logic                       scale_over_r  [WORD_ENTRIES];
  logic        [AMOUNT_W-1:0] scale_amount_r[WORD_ENTRIES];
  logic        [  TERM_W-1:0] term_r        [WORD_ENTRIES];
  logic        [    TERM_W:0] pair_r        [           2];
  logic        [ GROUP_W-1:0] group_r;
  logic        [ TOTAL_W-1:0] total_r;
  logic        [ TOTAL_W-1:0] total_open;
  logic        [  TERM_W-1:0] sat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      norm_pipe_r  <= '0;
      first_pipe_r <= '0;
    end else begin
      norm_pipe_r  <= {norm_pipe_r[NP_OUT-1:1], i_ctl.norm};
      first_pipe_r <= {first_pipe_r[NP_TOTAL-1:1], i_ctl.norm && i_ctl.norm_first};
    end
  end

  // e = 2 * (t + ew + s) - 16, decoded into shift controls one stage ahead
  // of the square
  assign e_base = E_W'(2) * (E_W'(i_w_exp) + E_W'(s_norm_r)) - E_W'(16);

  always_comb begin
    for (int n = 0; n < WORD_ENTRIES; n++) begin
      scale_e[n]   = e_base + E_W'({t_mid_r[MUL_LAT-2][n], 1'b0});
      scale_mag[n] = scale_e[n][E_W-1] ? E_W'(-scale_e[n]) : E_W'(scale_e[n]);
    end
  end

  always_ff @(posedge i_clk) begin
    t_mid_r[0] <= t_mul_r;
    for (int i = 1; i < MUL_LAT - 1; i++) begin
      t_mid_r[i] <= t_mid_r[i-1];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < WORD_ENTRIES; n++) begin
      scale_left_r[n]   <= !scale_e[n][E_W-1];
      scale_over_r[n]   <= scale_mag[n] > E_W'(TERM_W);
      scale_amount_r[n] <= scale_mag[n][AMOUNT_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (norm_pipe_r[NP_SCALE]) begin
      for (int n = 0; n < WORD_ENTRIES; n++) begin
        term_r[n] <= scale_square(prod[n][SQ_W-1:0], scale_left_r[n], scale_over_r[n],
                                  scale_amount_r[n]);
      end
    end
    if (norm_pipe_r[NP_PAIR]) begin
      pair_r[0] <= (TERM_W + 1)'(wide_add(ADD_W'(term_r[0]), ADD_W'(term_r[1])));
      pair_r[1] <= (TERM_W + 1)'(wide_add(ADD_W'(term_r[2]), ADD_W'(term_r[3])));
    end
    if (norm_pipe_r[NP_GROUP]) begin
      group_r <= GROUP_W'(wide_add(ADD_W'(pair_r[0]), ADD_W'(pair_r[1])));
    end
  end

  // Terms are never negative, so saturating once after the last group gives
  // the same d as saturating every partial sum.
  assign total_open = first_pipe_r[NP_TOTAL] ? '0 : total_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      total_r <= '0;
      sat_r   <= '0;
    end else begin
      if (norm_pipe_r[NP_TOTAL]) begin
        total_r <= TOTAL_W'(wide_add(ADD_W'(total_open), ADD_W'(group_r)));
      end
      if (norm_pipe_r[NP_SAT]) begin
        sat_r <= (total_r[TOTAL_W-1:TERM_W] != '0) ? TERM_MAX : total_r[TERM_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Output
  // ==========================================================================
  logic d_load;

  assign d_load = norm_pipe_r[NP_OUT] && !norm_pipe_r[NP_OUT-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_d_valid <= 1'b0;
      o_d       <= '0;
    end else begin
      o_d_valid <= d_load;
      if (d_load) begin
        o_d <= (bad_out_r || !pix_out_r) ? '0 : sat_r;
      end
    end
  end

  assign o_stat     = stat_out_r;
  assign o_no_stats = bad_out_r;
  assign o_pix      = pix_out_r;

  always_comb begin
    for (int b = 0; b < DET_BANDS; b++) begin
      o_x[b] = x_out_r[b];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (NP_OUT != LANE_NORM_LAT) begin : g_norm_lat_mismatch
    $error("norm pipeline of %0d stages differs from LANE_NORM_LAT", NP_OUT);
  end

`ifndef SYNTHESIS
  localparam int D_DELAY = NORM_CYCLES + LANE_NORM_LAT;

  logic signed [  ACC_W+1:0] close_wide;
  logic        [  TOTAL_W:0] total_wide;
  logic        [D_DELAY-1:0] d_due_r;

  assign close_wide = (ACC_W + 2)'(acc_r) + (ACC_W + 2)'(sum_a_r[0]) + (ACC_W + 2)'(sum_a_r[1]);
  assign total_wide = (TOTAL_W + 1)'(total_open) + (TOTAL_W + 1)'(group_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_due_r <= '0;
    end else begin
      d_due_r <= {d_due_r[D_DELAY-2:0], i_ctl.norm && i_ctl.norm_first};
    end
  end

  // W word 0 arrives two cycles after the slot start
  a_w_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_w.valid && i_w.first |-> $past(
      i_ctl.start, 2
  ));

  // Exactly one d per norm window, at the lane's d cycle
  a_d_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_d_valid == d_due_r[D_DELAY-1]);

  // Exact accumulator and row rounding ranges
  a_acc_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pair_valid_r |-> close_wide == (ACC_W + 2)'(close_sum));
  a_total_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    norm_pipe_r[NP_TOTAL] |-> !total_wide[TOTAL_W]);
  a_row_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    round1_valid_r |-> round1_mag_r[ACC_W-1:ACC_W-2] == '0);

  // Held row never meets a second close
  a_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(held_valid_r && close1_valid_r && close2_valid_r));

  // Loading never meets the slot start
  a_load_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(load_valid_r && i_ctl.start));
`endif

endmodule
