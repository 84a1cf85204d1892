// ============================================================================
// ino_score_lane.sv : one score lane, y = W(x - mu) and d = |y|^2
// ============================================================================

module ino_score_lane
  import ino_pkg::*;
  import ino_score_pkg::*;
#(
  parameter  int DET_BANDS  = 64,
  parameter  int TARGETS    = 0,
  localparam int MF_TARGETS = (TARGETS > 0) ? TARGETS : 1
) (
  input  logic                                            i_clk,
  input  logic                                            i_rst_n,
  input  score_ctl_t                                      i_ctl,
  input  score_w_t                                        i_w,
  input  score_feed_common_t                              i_feed,
  input  score_sample_t                                   i_sample,
  output logic                                            o_d_valid,
  output logic               [       D_W-1:0]             o_d,
  output pix_status_t                                     o_stat,
  output logic                                            o_no_stats,
  output logic                                            o_pix,
  output logic               [ DET_BANDS-1:0][   X_W-1:0] o_x,
  // Matched filter, unused at TARGETS 0
  input  logic               [MF_TARGETS-1:0][  VM_W-1:0] i_mf_coef,
  input  score_mf_const_t                                 i_mf_const,
  input  logic               [MF_TARGETS-1:0]             i_mf_mask,
  input  logic               [MF_TARGETS-1:0][  EV_W-1:0] i_mf_ev,
  output logic               [MF_TARGETS-1:0][MF_F_W-1:0] o_mf_f,
  output logic               [MF_TARGETS-1:0]             o_mf_mask,
  output logic               [MF_TARGETS-1:0][  EV_W-1:0] o_mf_ev
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int NORM_CYCLES = DET_BANDS / WORD_ENTRIES;
  localparam int BAND_W      = $clog2(DET_BANDS);
  localparam int MAG_W       = Z_W - 1;
  localparam int TERM_W      = D_W;
  localparam int TOTAL_W     = TERM_W + 2 + $clog2(NORM_CYCLES);
  localparam int AMOUNT_W    = $clog2(TERM_W + 1);

  // Copies of a wide mask or select, each for one slice of the word
  localparam int SLICES       = 4;
  localparam int SLICE_W      = (ACC_W + SLICES - 1) / SLICES;
  localparam int TERM_SLICE_W = TERM_W / SLICES;
  localparam int SEL_COPIES   = 8;

  // Norm flag pipeline, stages counted from the ym operand load. The sum
  // is resolved in the three stages from NP_SUM + 1 to NP_HIGH.
  localparam int NP_SCALE = MUL_LAT + 1;
  localparam int NP_SUM   = NP_SCALE + 1;
  localparam int NP_HIGH  = NP_SUM + 3;
  localparam int NP_OUT   = NP_HIGH + 1;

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
  // direction, range and amount of the shift come decoded from e. A left
  // shift saturates when a bit of sq at or above TERM_W - amount is set,
  // which a shift of its own by that distance finds, so the amount does not
  // fan out over the saturation test as well.
  function automatic logic [TERM_W-1:0] scale_square(input logic [SQ_W-1:0] sq,
                                                     input logic left, input logic over,
                                                     input logic [AMOUNT_W-1:0] amount,
                                                     input logic [AMOUNT_W-1:0] test_shift);
    logic [TERM_W-1:0] term;
    if (left) begin
      if (over) begin
        term = (sq != '0) ? TERM_MAX : '0;
      end else begin
        term = ((sq >> test_shift) != '0) ? TERM_MAX : TERM_W'({{TERM_W{1'b0}}, sq} << amount);
      end
    end else begin
      if (over) begin
        term = '0;
      end else begin
        term = TERM_W'({{TERM_W{1'b0}}, sq} >> amount);
      end
    end
    return term;
  endfunction

  // ==========================================================================
  // Load, z = x * 2^16 - mu
  // ==========================================================================
  logic                            load_valid_r;
  logic                            load_first_r;
  logic                            load_last_r;
  logic          [     BAND_W-1:0] load_band_r;
  logic signed   [        Z_W-1:0] load_z_r;
  logic                            load_mu_bad_r;
  score_sample_t                   load_sample_r;
  logic          [    MU_FRAC-1:0] load_frac;
  logic          [Z_W-MU_FRAC-1:0] load_whole;

  // The fraction of x * 2^16 is zero, so the low part of z is the negated
  // fraction of mu, and the whole part borrows when that fraction is not
  // zero. The parts are formed apart, which keeps the borrow off a ripple
  // over the whole word.
  always_comb begin
    load_frac = -i_feed.mu[MU_FRAC-1:0];
    load_whole = (Z_W - MU_FRAC)'(i_sample.x) - (Z_W - MU_FRAC)'(i_feed.mu[MU_W-1:MU_FRAC])
                 - (Z_W - MU_FRAC)'(|i_feed.mu[MU_FRAC-1:0]);
  end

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
      load_z_r      <= {load_whole, load_frac};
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
  logic signed [ Z_W-1:0] z_act_r      [DET_BANDS];
  logic        [ S_W-1:0] s_act_r;
  logic        [ S_W-1:0] s_norm_r;
  logic                   mu_bad_act_r;
  logic                   w_bad_r;
  logic                   bad_norm_r;
  logic signed [WE_W-1:0] exp_act_r;
  logic signed [WE_W-1:0] exp_norm_r;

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

  // The exponent of the slot's own segment comes with W word 0 and follows
  // the pixel to its norm, because the next slot may read another segment
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exp_act_r  <= '0;
      exp_norm_r <= '0;
    end else begin
      if (i_ctl.start) begin
        exp_norm_r <= exp_act_r;
      end
      if (i_w.valid && i_w.first) begin
        exp_act_r <= i_w.exp;
      end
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
  logic [NP_SUM-1:1] first_pipe_r;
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
  // decoded into lane registers one cycle ahead of the products. Each mask
  // and each select of a wide word is held in copies that drive one slice
  // of the word apiece. All are kept, because synthesis would otherwise
  // merge the copies with each other and with the equal registers of the
  // next lane, which restores the fan-out.
  (* keep *) logic [WORD_ENTRIES-1:0][SLICES-1:0] take_a_r;
  (* keep *) logic [WORD_ENTRIES-1:0][SLICES-1:0] take_b_r;
  (* keep *) logic [WORD_ENTRIES-1:0][SLICES-1:0] take_c_r;
  (* keep *) logic [  2*SLICES-1:0]               acc_clear_r;
  (* keep *) logic                                acc_valid_r;
  (* keep *) logic                                acc_any_r;
  (* keep *) logic                                acc_two_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_a_r    <= '0;
      take_b_r    <= '0;
      take_c_r    <= '0;
      acc_clear_r <= '0;
      acc_valid_r <= 1'b0;
      acc_any_r   <= 1'b0;
      acc_two_r   <= 1'b0;
    end else begin
      for (int n = 0; n < WORD_ENTRIES; n++) begin
        take_a_r[n] <= {SLICES{i_ctl.acc_valid && seg_a[n]}};
        take_b_r[n] <= {SLICES{i_ctl.acc_valid && seg_b[n]}};
        take_c_r[n] <= {SLICES{i_ctl.acc_valid && seg_c[n]}};
      end
      acc_clear_r <= {(2 * SLICES) {i_ctl.acc_first}};
      acc_valid_r <= i_ctl.acc_valid;
      acc_any_r   <= seg_any;
      acc_two_r   <= seg_two;
    end
  end

  // Product sign-extended to ACC_W, each slice under its own mask copy
  function automatic logic [ACC_W-1:0] masked(input logic [PROD_W-1:0] value,
                                              input logic [SLICES-1:0] take);
    logic [ACC_W-1:0] wide;
    wide = ACC_W'($signed(value));
    for (int i = 0; i < ACC_W; i++) begin
      wide[i] = wide[i] & take[i/SLICE_W];
    end
    return wide;
  endfunction

  function automatic cs_pair_t segment_sum(input logic [PROD_W-1:0] product[WORD_ENTRIES],
                                           input logic [WORD_ENTRIES-1:0][SLICES-1:0] take);
    cs_pair_t front;
    cs_pair_t back;
    front.save  = masked(product[0], take[0]);
    front.carry = masked(product[1], take[1]);
    back.save   = masked(product[2], take[2]);
    back.carry  = masked(product[3], take[3]);
    return add_pairs(front, back);
  endfunction

  // ==========================================================================
  // Accumulate, segment sums then exact row sums
  // ==========================================================================
  // Segment sums and the open row stay in carry-save form, so the row loop
  // is two full-adder levels deep. A closed row leaves with its low chunk
  // resolved.
  cs_pair_t                       seg_a_r;
  cs_pair_t                       seg_b_r;
  cs_pair_t                       seg_c_r;
  (* keep *) logic                pair_valid_r;
  (* keep *) logic                pair_two_r;
  (* keep *) logic [2*SLICES-1:0] load_rest_r;
  (* keep *) logic [2*SLICES-1:0] load_close_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_valid_r <= 1'b0;
      pair_two_r   <= 1'b0;
      load_rest_r  <= '0;
      load_close_r <= '0;
    end else begin
      pair_valid_r <= acc_valid_r;
      pair_two_r   <= acc_two_r;
      load_rest_r  <= {(2 * SLICES) {acc_valid_r && acc_any_r}};
      load_close_r <= {(2 * SLICES) {acc_valid_r && !acc_any_r}};
    end
  end

  // Masks are zero outside valid words, so the segment sums need no enable
  always_ff @(posedge i_clk) begin
    seg_a_r <= segment_sum(prod, take_a_r);
    seg_b_r <= segment_sum(prod, take_b_r);
    seg_c_r <= segment_sum(prod, take_c_r);
  end

  cs_pair_t acc_r;
  cs_pair_t close_pair;
  cs_pair_t acc_nxt;
  cs_low_t  close1_r;
  cs_low_t  close2_r;
  logic     close1_valid_r;
  logic     close2_valid_r;

  assign close_pair = add_pairs(acc_r, seg_a_r);

  // Word 0 starts from zero. The clear may drop the update of the word
  // ahead of it, which is the last word of a slot and leaves no open row.
  always_comb begin
    for (int i = 0; i < ACC_W; i++) begin
      int copy;
      copy = i / SLICE_W;
      acc_nxt.save[i] = acc_clear_r[copy]  ? 1'b0
                      : load_rest_r[copy]  ? seg_c_r.save[i]
                      : load_close_r[copy] ? close_pair.save[i]
                      : acc_r.save[i];
      acc_nxt.carry[i] = acc_clear_r[SLICES+copy]  ? 1'b0
                       : load_rest_r[SLICES+copy]  ? seg_c_r.carry[i]
                       : load_close_r[SLICES+copy] ? close_pair.carry[i]
                       : acc_r.carry[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r          <= '0;
      close1_valid_r <= 1'b0;
      close2_valid_r <= 1'b0;
    end else begin
      acc_r          <= acc_nxt;
      close1_valid_r <= pair_valid_r && load_rest_r[0];
      close2_valid_r <= pair_valid_r && pair_two_r;
    end
  end

  always_ff @(posedge i_clk) begin
    close1_r <= resolve_low(close_pair);
    close2_r <= resolve_low(seg_b_r);
  end

  // ==========================================================================
  // Row rounding, ym = acc >>> t
  // ==========================================================================
  // Word 0 closes rows 0 and 1 together. The second row waits in held_r and
  // goes ahead of later rows, which arrive at most one per cycle. The middle
  // and high chunks are resolved on the way.
  localparam int LOW_ZERO_W = YM_W - 1;

  function automatic cs_low_t pick_low(input logic [SEL_COPIES-1:0] select,
                                       input cs_low_t when_set, input cs_low_t when_clear);
    logic [$bits(cs_low_t)-1:0] set_bits;
    logic [$bits(cs_low_t)-1:0] clear_bits;
    logic [$bits(cs_low_t)-1:0] picked;
    set_bits   = when_set;
    clear_bits = when_clear;
    for (int i = 0; i < $bits(cs_low_t); i++) begin
      picked[i] = select[i*SEL_COPIES/$bits(cs_low_t)] ? set_bits[i] : clear_bits[i];
    end
    return picked;
  endfunction

  cs_low_t                          held_r;
  logic                             held_valid_r;
  (* keep *) logic [SEL_COPIES-1:0] held_pick_r;
  cs_mid_t                          round0_r;
  logic                             round0_valid_r;
  logic            [     ACC_W-1:0] round0_row;
  logic signed     [     ACC_W-1:0] round1_acc_r;
  (* keep *) logic [    SLICES-1:0] round1_sign_r;
  logic                             round1_valid_r;
  logic            [     ACC_W-1:0] round1_flip;
  logic                             round1_power;
  logic signed     [     ACC_W-1:0] round2_acc_r;
  logic            [       T_W-1:0] round2_t_r;
  logic                             round2_valid_r;
  logic signed     [      YM_W-1:0] round2_ym;
  score_y_t                         y_work_r       [DET_BANDS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r   <= 1'b0;
      held_pick_r    <= '0;
      round0_valid_r <= 1'b0;
      round1_valid_r <= 1'b0;
      round2_valid_r <= 1'b0;
    end else begin
      held_valid_r   <= held_valid_r ? close1_valid_r : close2_valid_r;
      held_pick_r    <= {SEL_COPIES{held_valid_r ? close1_valid_r : close2_valid_r}};
      round0_valid_r <= held_valid_r || close1_valid_r;
      round1_valid_r <= round0_valid_r;
      round2_valid_r <= round1_valid_r;
    end
  end

  // The sign of a row is inverted over the word, so its bit length is that
  // of |acc| but for acc = -2^k, which is one shorter. Those rows have every
  // bit below YM_W - 1 clear and a run of ones above.
  always_comb begin
    for (int i = 0; i < ACC_W; i++) begin
      round1_flip[i] = round1_acc_r[i] ^ round1_sign_r[i/SLICE_W];
    end
    round1_power = round1_acc_r[ACC_W-1]
                && (round1_acc_r[LOW_ZERO_W-1:0] == '0)
                && ((~round1_acc_r[ACC_W-1:LOW_ZERO_W+1] & round1_acc_r[ACC_W-2:LOW_ZERO_W]) == '0);
  end

  assign round0_row = resolve_high(round0_r);

  always_ff @(posedge i_clk) begin
    held_r        <= held_valid_r ? close1_r : close2_r;
    round0_r      <= resolve_mid(pick_low(held_pick_r, held_r, close1_r));
    round1_acc_r  <= round0_row;
    round1_sign_r <= {SLICES{round0_row[ACC_W-1]}};
    round2_acc_r  <= round1_acc_r;
    round2_t_r    <= row_shift(round1_flip) + T_W'(round1_power);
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
  // The shift controls are held in one copy for each slice of a term. The
  // terms of a window are summed in carry-save form, and the three stages
  // after the sum resolve it a chunk at a time. Those stages and the sum run
  // freely, because the first term of a window clears the sum and d is
  // taken at a fixed stage after the last.
  logic            [     T_W-1:0] t_mid_r       [MUL_LAT-1][WORD_ENTRIES];
  logic signed     [     E_W-1:0] e_base;
  logic signed     [     E_W-1:0] scale_e       [WORD_ENTRIES];
  logic            [     E_W-1:0] scale_mag     [WORD_ENTRIES];
  (* keep *) logic [  SLICES-1:0] scale_left_r  [WORD_ENTRIES];
  (* keep *) logic [  SLICES-1:0] scale_over_r  [WORD_ENTRIES];
  (* keep *) logic [AMOUNT_W-1:0] scale_amount_r[WORD_ENTRIES][SLICES];
  (* keep *) logic [AMOUNT_W-1:0] scale_test_r  [WORD_ENTRIES][SLICES];
  logic            [  TERM_W-1:0] term_r        [WORD_ENTRIES];
  (* keep *) logic [2*SLICES-1:0] sum_first_r;
  cs_pair_t                       sum_open;
  cs_pair_t                       sum_r;
  cs_low_t                        sum_low_r;
  cs_mid_t                        sum_mid_r;
  logic            [   ACC_W-1:0] sum_total;
  logic            [  TERM_W-1:0] total_r;
  (* keep *) logic [  SLICES-1:0] total_over_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      norm_pipe_r  <= '0;
      first_pipe_r <= '0;
      sum_first_r  <= '0;
    end else begin
      norm_pipe_r  <= {norm_pipe_r[NP_OUT-1:1], i_ctl.norm};
      first_pipe_r <= {first_pipe_r[NP_SUM-2:1], i_ctl.norm && i_ctl.norm_first};
      sum_first_r  <= {(2 * SLICES) {first_pipe_r[NP_SUM-1]}};
    end
  end

  // e = 2 * (t + ew + s) - 16, decoded into shift controls one stage ahead
  // of the square
  assign e_base = E_W'(2) * (E_W'(exp_norm_r) + E_W'(s_norm_r)) - E_W'(16);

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
      scale_left_r[n] <= {SLICES{!scale_e[n][E_W-1]}};
      scale_over_r[n] <= {SLICES{scale_mag[n] > E_W'(TERM_W)}};
      for (int q = 0; q < SLICES; q++) begin
        scale_amount_r[n][q] <= scale_mag[n][AMOUNT_W-1:0];
        scale_test_r[n][q]   <= AMOUNT_W'(TERM_W) - scale_mag[n][AMOUNT_W-1:0];
      end
    end
  end

  // Each slice of a term is cut from a shifter of its own
  always_ff @(posedge i_clk) begin
    for (int n = 0; n < WORD_ENTRIES; n++) begin
      for (int q = 0; q < SLICES; q++) begin
        logic [TERM_W-1:0] whole;
        whole = scale_square(prod[n][SQ_W-1:0], scale_left_r[n][q], scale_over_r[n][q],
                             scale_amount_r[n][q], scale_test_r[n][q]);
        for (int i = q * TERM_SLICE_W; i < (q + 1) * TERM_SLICE_W; i++) begin
          term_r[n][i] <= whole[i];
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < ACC_W; i++) begin
      sum_open.save[i]  = sum_r.save[i] && !sum_first_r[i/SLICE_W];
      sum_open.carry[i] = sum_r.carry[i] && !sum_first_r[SLICES+i/SLICE_W];
    end
  end

  // Terms are never negative, so saturating once after the last term gives
  // the same d as saturating every partial sum.
  always_ff @(posedge i_clk) begin
    sum_r <= add_pairs(add3(ACC_W'(term_r[0]), ACC_W'(term_r[1]), ACC_W'(term_r[2])),
                       add3(ACC_W'(term_r[3]), sum_open.save, sum_open.carry));
    sum_low_r <= resolve_low(sum_r);
    sum_mid_r <= resolve_mid(sum_low_r);
  end

  assign sum_total = resolve_high(sum_mid_r);

  always_ff @(posedge i_clk) begin
    total_r      <= sum_total[TERM_W-1:0];
    total_over_r <= {SLICES{sum_total[ACC_W-1:TERM_W] != '0}};
  end

  // ==========================================================================
  // Output
  // ==========================================================================
  logic              d_load;
  logic [TERM_W-1:0] d_sat;

  assign d_load = norm_pipe_r[NP_OUT] && !norm_pipe_r[NP_OUT-1];

  always_comb begin
    for (int i = 0; i < TERM_W; i++) begin
      d_sat[i] = total_r[i] || total_over_r[i/TERM_SLICE_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_d_valid <= 1'b0;
      o_d       <= '0;
    end else begin
      o_d_valid <= d_load;
      if (d_load) begin
        o_d <= (bad_out_r || !pix_out_r) ? '0 : d_sat;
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
  // Matched filter
  // ==========================================================================
  if (TARGETS > 0) begin : g_mf
    ino_score_mf #(
      .TARGETS(TARGETS)
    ) u_mf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_hand_over (i_ctl.hand_over),
      .i_w_first   (i_w.valid && i_w.first),
      .i_load_valid(i_feed.valid),
      .i_load_first(i_feed.first),
      .i_load_last (i_feed.last),
      .i_mu_ok     (i_feed.mu_ok),
      .i_x         (i_sample.x),
      .i_pix       (i_sample.pix),
      .i_coef      (i_mf_coef),
      .i_const     (i_mf_const),
      .i_half_mask (i_mf_mask),
      .i_half_ev   (i_mf_ev),
      .o_f         (o_mf_f),
      .o_mask      (o_mf_mask),
      .o_ev        (o_mf_ev)
    );
  end else begin : g_no_mf
    logic unused_mf;

    assign unused_mf = (^i_mf_coef) ^ (^i_mf_const) ^ (^i_mf_mask) ^ (^i_mf_ev);
    assign o_mf_f    = '0;
    assign o_mf_mask = '0;
    assign o_mf_ev   = '0;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (NP_OUT != LANE_NORM_LAT) begin : g_norm_lat_mismatch
    $error("norm pipeline of %0d stages differs from LANE_NORM_LAT", NP_OUT);
  end

`ifndef SYNTHESIS
  localparam int D_DELAY = NORM_CYCLES + LANE_NORM_LAT;
  localparam int EXACT_W = ACC_W + 4;

  // Exact shadow of the open row, for the carry-save range check
  function automatic logic signed [EXACT_W-1:0] exact_segment(
      input logic [PROD_W-1:0] product[WORD_ENTRIES],
      input logic [WORD_ENTRIES-1:0][SLICES-1:0] take);
    logic signed [EXACT_W-1:0] sum;
    sum = '0;
    for (int n = 0; n < WORD_ENTRIES; n++) begin
      if (take[n][0]) begin
        sum = sum + EXACT_W'($signed(product[n]));
      end
    end
    return sum;
  endfunction

  logic signed [EXACT_W-1:0] exact_seg_a_r;
  logic signed [EXACT_W-1:0] exact_seg_c_r;
  logic signed [EXACT_W-1:0] exact_acc_r;
  logic signed [EXACT_W-1:0] exact_close;
  logic        [  ACC_W-1:0] close_value;
  logic        [D_DELAY-1:0] d_due_r;

  assign exact_close = exact_acc_r + exact_seg_a_r;
  assign close_value = close_pair.save + close_pair.carry;

  always_ff @(posedge i_clk) begin
    exact_seg_a_r <= exact_segment(prod, take_a_r);
    exact_seg_c_r <= exact_segment(prod, take_c_r);
    if (acc_clear_r[0]) begin
      exact_acc_r <= '0;
    end else if (load_rest_r[0]) begin
      exact_acc_r <= exact_seg_c_r;
    end else if (load_close_r[0]) begin
      exact_acc_r <= exact_close;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_due_r <= '0;
    end else begin
      d_due_r <= {d_due_r[D_DELAY-2:0], i_ctl.norm && i_ctl.norm_first};
    end
  end

  // W word 0 arrives two cycles after the slot start
  a_w_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n [*2] ##1 (i_w.valid && i_w.first) |-> $past(i_ctl.start, 2));

  // Exactly one d per norm window, at the lane's d cycle
  a_d_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_d_valid == d_due_r[D_DELAY-1]);

  // Exact accumulator and row rounding ranges
  a_acc_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_rest_r[0] |-> exact_close == EXACT_W'($signed(close_value)));
  a_total_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    norm_pipe_r[NP_HIGH] |-> sum_total[ACC_W-1:TOTAL_W] == '0);
  a_row_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    round1_valid_r |-> (round1_acc_r[ACC_W-1] == round1_acc_r[ACC_W-2])
                       && (round1_acc_r != {2'b11, {(ACC_W - 2) {1'b0}}}));

  // Held row never meets a second close
  a_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(held_valid_r && close1_valid_r && close2_valid_r));

  // The slot start moves the exponent and shift of the norm, and never
  // falls between a norm load and the scale stage of that term
  a_norm_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ctl.start |-> !i_ctl.norm && (norm_pipe_r[MUL_LAT-1:1] == '0));

  // Loading never meets the slot start
  a_load_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(load_valid_r && i_ctl.start));
`endif

endmodule
