// ============================================================================
// ino_score_engine.sv : score lanes with their W, control and feed chains
// ============================================================================

module ino_score_engine
  import ino_pkg::*;
  import ino_score_pkg::*;
#(
  parameter  int PIXELS       = 1024,
  parameter  int DET_BANDS    = 64,
  parameter  int LANES        = 4,
  parameter  int TARGETS      = 0,
  localparam int W_WORDS      = w_words(DET_BANDS),
  localparam int W_ADDR_W     = $clog2(W_WORDS),
  localparam int MF_TARGETS   = (TARGETS > 0) ? TARGETS : 1,
  localparam int MU_DATA_W    = mu_data_w(TARGETS),
  localparam int CONST_ADDR_W = addr_bits(mu_words(DET_BANDS, MF_TARGETS))
) (
  input  logic                                                       i_clk,
  input  logic                                                       i_rst_n,
  input  sched_t                                                     i_sched,
  input  seg_sched_t                                                 i_seg,
  // Coefficient bank
  output logic                                                       o_w_rd,
  output logic        [    W_ADDR_W-1:0]                             o_w_addr,
  input  logic        [    W_WORD_W-1:0]                             i_w_rdata,
  input  logic                                                       i_w_ok,
  input  logic signed [        WE_W-1:0]                             i_w_exp,
  // Coefficient bank, matched filter. Word DET_BANDS + k of the feed
  // segment's active mu RAM is read at slot cycle (D - 1) x WPB + 1 + k of a
  // feed slot, and bits 63:0 return with the read's ok flag EDAC_RD_LAT
  // cycles later. The target mask and exponents of the half return with
  // the W words, as the bank exponent does.
  output logic                                                       o_const_rd,
  output logic        [CONST_ADDR_W-1:0]                             o_const_addr,
  input  logic        [  MF_CONST_W-1:0]                             i_const_rdata,
  input  logic                                                       i_const_ok,
  input  logic        [  MF_TARGETS-1:0]                             i_mf_mask,
  input  logic        [  MF_TARGETS-1:0][      EV_W-1:0]             i_mf_ev,
  // Feed from the transposer, whole mu words
  input  logic                                                       i_feed_valid,
  input  logic        [             5:0]                             i_feed_band,
  input  logic                                                       i_feed_first,
  input  logic                                                       i_feed_last,
  input  logic        [       LANES-1:0][       X_W-1:0]             i_feed_x,
  input  logic        [   MU_DATA_W-1:0]                             i_feed_mu,
  input  logic                                                       i_feed_mu_ok,
  input  pix_status_t [       LANES-1:0]                             i_feed_stat,
  input  logic        [       LANES-1:0]                             i_feed_pix,
  // Scores
  output logic        [       LANES-1:0]                             o_lane_d_valid,
  output logic        [       LANES-1:0][       D_W-1:0]             o_lane_d,
  output pix_status_t [       LANES-1:0]                             o_lane_stat,
  output logic        [       LANES-1:0]                             o_lane_no_stats,
  output logic        [       LANES-1:0]                             o_lane_pix,
  output logic        [       LANES-1:0][ DET_BANDS-1:0][   X_W-1:0] o_lane_x,
  // Matched-filter results, with d
  output logic        [       LANES-1:0][MF_TARGETS-1:0][MF_F_W-1:0] o_lane_mf_f,
  output logic        [       LANES-1:0][MF_TARGETS-1:0]             o_lane_mf_mask,
  output logic        [       LANES-1:0][MF_TARGETS-1:0][  EV_W-1:0] o_lane_mf_ev
);

  // ==========================================================================
  // Schedule constants
  // ==========================================================================
  localparam int SLOT_CYCLES = slot_cycles(DET_BANDS, LANES);
  localparam int SLOTS       = slots_per_line(PIXELS, LANES);
  localparam int NORM_CYCLES = DET_BANDS / WORD_ENTRIES;

  // Lane-local cycle u of lane 0 is schedule cycle u + LANE_BASE. A control
  // field decoded at cyc reaches lane 0 one cycle later, so decode(u) is
  // u + LANE_BASE - 1.
  localparam int START_U   = -2;
  localparam int HAND_U    = 4;
  localparam int NORM_U    = W_WORDS;
  localparam int START_CYC = START_U + LANE_BASE - 1;
  localparam int HAND_CYC  = HAND_U + LANE_BASE - 1;
  localparam int NORM_CYC  = NORM_U + LANE_BASE - 1;
  // Row ends of word u are decoded with its columns and reach the lane at
  // u + MUL_LAT. Every lane keeps its own registered copy for the products
  // at u + MUL_LAT + 1.
  localparam int ACC_DELAY = MUL_LAT;

  localparam logic [SLOT_W-1:0] SLOT_LAST  = SLOT_W'(SLOTS);
  localparam logic [SLOT_W-1:0] SLOT_FINAL = SLOT_W'(SLOTS + 1);

  // Constant word reads, target 0 one cycle after the last mu read
  localparam int                CONST_CYC  = (DET_BANDS - 1) * words_per_band(LANES) + 1;
  localparam logic [SLOT_W-1:0] FEED_SLOTS = SLOT_W'(SLOTS);

  // ==========================================================================
  // W reads, slots 1 to SLOTS, cycles 0 to W_WORDS-1
  // ==========================================================================
  logic                rd_nxt;
  logic [W_ADDR_W-1:0] addr_nxt;
  logic                rd_first_r;
  logic                rd_d1_r;
  logic                rd_first_d1_r;
  logic                rd_d2_r;
  logic                rd_first_d2_r;

  always_comb begin
    rd_nxt   = 1'b0;
    addr_nxt = '0;
    if (i_sched.run) begin
      if (i_sched.cyc == CYC_W'(SLOT_CYCLES - 1)) begin
        rd_nxt = (i_sched.slot < SLOT_LAST);
      end else if (i_sched.cyc < CYC_W'(W_WORDS - 1)) begin
        rd_nxt   = (i_sched.slot != '0) && (i_sched.slot <= SLOT_LAST);
        addr_nxt = W_ADDR_W'(i_sched.cyc + 1'b1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_w_rd        <= 1'b0;
      o_w_addr      <= '0;
      rd_first_r    <= 1'b0;
      rd_d1_r       <= 1'b0;
      rd_first_d1_r <= 1'b0;
      rd_d2_r       <= 1'b0;
      rd_first_d2_r <= 1'b0;
    end else begin
      o_w_rd        <= rd_nxt;
      o_w_addr      <= addr_nxt;
      rd_first_r    <= rd_nxt && (addr_nxt == '0);
      rd_d1_r       <= o_w_rd;
      rd_first_d1_r <= rd_first_r;
      rd_d2_r       <= rd_d1_r;
      rd_first_d2_r <= rd_first_d1_r;
    end
  end

  // ==========================================================================
  // Triangle tracking, row and column of each entry of a word
  // ==========================================================================
  logic [       ROW_W-1:0]            track_row_r;
  logic [       COL_W-1:0]            track_col_r;
  logic [       ROW_W-1:0]            track_row_nxt;
  logic [       COL_W-1:0]            track_col_nxt;
  logic [WORD_ENTRIES-1:0][COL_W-1:0] track_cols;
  logic [WORD_ENTRIES-1:0]            track_end;
  logic [WORD_ENTRIES-1:0]            track_live;

  // Entry n places after (row, col) in row order. Every entry is placed on
  // its own, without a chain through the entries ahead of it. A step of up
  // to four entries ends at most two rows further on, and two only from
  // row 0 or 1.
  function automatic logic [ROW_W+COL_W-1:0] track_step(input logic [ROW_W-1:0] row,
                                                        input logic [COL_W-1:0] col,
                                                        input logic [2:0] n);
    logic [ROW_W-1:0] left;
    logic [      2:0] over;
    left = row - ROW_W'(col);
    if ((left[ROW_W-1:2] != '0) || (n <= {1'b0, left[1:0]})) begin
      return {row, col + COL_W'(n)};
    end
    over = n - {1'b0, left[1:0]} - 3'd1;
    if ((row >= ROW_W'(2)) || (ROW_W'(over) <= row + 1'b1)) begin
      return {row + 1'b1, COL_W'(over)};
    end
    return {row + ROW_W'(2), COL_W'(over) - COL_W'(row) - COL_W'(2)};
  endfunction

  always_comb begin
    for (int n = 0; n < WORD_ENTRIES; n++) begin
      logic [ROW_W-1:0] row;
      logic [COL_W-1:0] col;
      {row, col}    = track_step(track_row_r, track_col_r, 3'(n));
      track_live[n] = (row < ROW_W'(DET_BANDS));
      track_cols[n] = track_live[n] ? col : '0;
      track_end[n]  = track_live[n] && (ROW_W'(col) == row);
    end
    {track_row_nxt, track_col_nxt} = track_step(track_row_r, track_col_r, 3'(WORD_ENTRIES));
  end

  // The tracker is cleared the cycle before word 0, which always follows a
  // gap in the reads, so the first-word select stays off the row chain.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_row_r <= '0;
      track_col_r <= '0;
    end else if (rd_first_d1_r) begin
      track_row_r <= '0;
      track_col_r <= '0;
    end else if (rd_d2_r) begin
      track_row_r <= track_row_nxt;
      track_col_r <= track_col_nxt;
    end
  end

  typedef struct packed {
    logic                    valid;
    logic                    first;
    logic [WORD_ENTRIES-1:0] ends;
    logic [WORD_ENTRIES-1:0] live;
  } acc_info_t;

  acc_info_t acc_pipe_r[ACC_DELAY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < ACC_DELAY; i++) begin
        acc_pipe_r[i] <= '0;
      end
    end else begin
      acc_pipe_r[0].valid <= rd_d2_r;
      acc_pipe_r[0].first <= rd_first_d2_r;
      acc_pipe_r[0].ends  <= track_end;
      acc_pipe_r[0].live  <= track_live;
      for (int i = 1; i < ACC_DELAY; i++) begin
        acc_pipe_r[i] <= acc_pipe_r[i-1];
      end
    end
  end

  // ==========================================================================
  // Lane 0 control
  // ==========================================================================
  score_ctl_t ctl_nxt;
  logic       slot_scored;
  logic       slot_normed;

  assign slot_scored = (i_sched.slot != '0) && (i_sched.slot <= SLOT_FINAL);
  assign slot_normed = (i_sched.slot > SLOT_W'(1)) && (i_sched.slot <= SLOT_FINAL);

  always_comb begin
    ctl_nxt = '0;
    ctl_nxt.start = i_sched.run && slot_scored && (i_sched.cyc == CYC_W'(START_CYC));
    ctl_nxt.hand_over = i_sched.run && slot_scored && (i_sched.cyc == CYC_W'(HAND_CYC));
    ctl_nxt.norm       = i_sched.run && slot_normed
                      && (i_sched.cyc >= CYC_W'(NORM_CYC))
                      && (i_sched.cyc < CYC_W'(NORM_CYC + NORM_CYCLES));
    ctl_nxt.norm_first = ctl_nxt.norm && (i_sched.cyc == CYC_W'(NORM_CYC));
    ctl_nxt.sel_valid = rd_d2_r;
    ctl_nxt.sel_col = track_cols;
    ctl_nxt.acc_valid = acc_pipe_r[ACC_DELAY-1].valid;
    ctl_nxt.acc_first = acc_pipe_r[ACC_DELAY-1].first;
    ctl_nxt.acc_end = acc_pipe_r[ACC_DELAY-1].ends;
    ctl_nxt.acc_live = acc_pipe_r[ACC_DELAY-1].live;
  end

  // ==========================================================================
  // Lane chains, one register per lane
  // ==========================================================================
  score_ctl_t         ctl_r [LANES];
  score_w_t           w_r   [LANES];
  score_feed_common_t feed_r[LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < LANES; k++) begin
        ctl_r[k]  <= '0;
        w_r[k]    <= '0;
        feed_r[k] <= '0;
      end
    end else begin
      ctl_r[0]        <= ctl_nxt;
      w_r[0].valid    <= rd_d2_r;
      w_r[0].first    <= rd_first_d2_r;
      w_r[0].ok       <= i_w_ok;
      w_r[0].exp      <= i_w_exp;
      w_r[0].mant     <= (rd_d2_r && i_w_ok) ? i_w_rdata : '0;
      feed_r[0].valid <= i_feed_valid;
      feed_r[0].band  <= i_feed_band;
      feed_r[0].first <= i_feed_first;
      feed_r[0].last  <= i_feed_last;
      feed_r[0].mu    <= i_feed_mu[MU_W-1:0];
      feed_r[0].mu_ok <= i_feed_mu_ok;
      for (int k = 1; k < LANES; k++) begin
        ctl_r[k]  <= ctl_r[k-1];
        w_r[k]    <= w_r[k-1];
        feed_r[k] <= feed_r[k-1];
      end
    end
  end

  // ==========================================================================
  // Matched filter, constant reads and lane chains
  // ==========================================================================
  // The constant of target k is read at slot cycle CONST_CYC + k of every
  // feed slot, right after the last mu read, so it comes from the half and
  // segment of the pixels being loaded. The read data returns EDAC_RD_LAT
  // cycles later and rides one register per lane like the feed.
  logic            [MF_TARGETS-1:0][VM_W-1:0] lane_coef [LANES];
  score_mf_const_t                            lane_const[LANES];
  logic            [MF_TARGETS-1:0]           lane_mask [LANES];
  logic            [MF_TARGETS-1:0][EV_W-1:0] lane_ev   [LANES];

  if (TARGETS > 0) begin : g_mf
    typedef struct packed {
      logic                valid;
      logic [TARGET_W-1:0] target;
    } const_tag_t;

    logic                                    const_rd_nxt;
    logic            [    TARGET_W-1:0]      const_target_nxt;
    logic            [CONST_ADDR_W-1:0]      const_addr_nxt;
    logic            [    TARGET_W-1:0]      const_target_r;
    const_tag_t                              const_tag_r  [EDAC_RD_LAT];
    logic            [TARGETS-1:0][VM_W-1:0] coef_r       [LANES];
    score_mf_const_t                         const_r      [LANES];
    logic            [TARGETS-1:0]           mask_r       [LANES];
    logic            [TARGETS-1:0][EV_W-1:0] ev_r         [LANES];

    always_comb begin
      const_rd_nxt     = 1'b0;
      const_target_nxt = '0;
      if (i_sched.run && (i_sched.slot < FEED_SLOTS)
          && (i_sched.cyc >= CYC_W'(CONST_CYC - 1))
          && (i_sched.cyc < CYC_W'(CONST_CYC - 1 + TARGETS))) begin
        const_rd_nxt     = 1'b1;
        const_target_nxt = TARGET_W'(i_sched.cyc - CYC_W'(CONST_CYC - 1));
      end
      const_addr_nxt = CONST_ADDR_W'(DET_BANDS) + CONST_ADDR_W'(const_target_nxt);
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        o_const_rd     <= 1'b0;
        o_const_addr   <= '0;
        const_target_r <= '0;
        for (int i = 0; i < EDAC_RD_LAT; i++) begin
          const_tag_r[i] <= '0;
        end
      end else begin
        o_const_rd            <= const_rd_nxt;
        o_const_addr          <= const_addr_nxt;
        const_target_r        <= const_target_nxt;
        const_tag_r[0].valid  <= o_const_rd;
        const_tag_r[0].target <= const_target_r;
        for (int i = 1; i < EDAC_RD_LAT; i++) begin
          const_tag_r[i] <= const_tag_r[i-1];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int k = 0; k < LANES; k++) begin
          const_r[k] <= '0;
          mask_r[k]  <= '0;
          ev_r[k]    <= '0;
        end
      end else begin
        const_r[0].valid  <= const_tag_r[EDAC_RD_LAT-1].valid;
        const_r[0].target <= const_tag_r[EDAC_RD_LAT-1].target;
        const_r[0].ok     <= i_const_ok;
        const_r[0].value  <= i_const_rdata;
        mask_r[0]         <= i_mf_mask;
        ev_r[0]           <= i_mf_ev;
        for (int k = 1; k < LANES; k++) begin
          const_r[k] <= const_r[k-1];
          mask_r[k]  <= mask_r[k-1];
          ev_r[k]    <= ev_r[k-1];
        end
      end
    end

    // Coefficients of the band ride with the feed's mu
    always_ff @(posedge i_clk) begin
      for (int t = 0; t < TARGETS; t++) begin
        coef_r[0][t] <= i_feed_mu[MU_W+t*VM_W+:VM_W];
      end
      for (int k = 1; k < LANES; k++) begin
        coef_r[k] <= coef_r[k-1];
      end
    end

    // Bits above the last coefficient of a band word are zero
    if (MU_DATA_W > MU_W + TARGETS * VM_W) begin : g_pad
      logic unused_pad;

      assign unused_pad = ^i_feed_mu[MU_DATA_W-1:MU_W+TARGETS*VM_W];
    end

    for (genvar k = 0; k < LANES; k++) begin : g_lane_mf
      assign lane_coef[k]  = coef_r[k];
      assign lane_const[k] = const_r[k];
      assign lane_mask[k]  = mask_r[k];
      assign lane_ev[k]    = ev_r[k];
    end
  end else begin : g_no_mf
    logic unused_mf;

    assign unused_mf    = (^i_const_rdata) ^ i_const_ok ^ (^i_mf_mask) ^ (^i_mf_ev);
    assign o_const_rd   = 1'b0;
    assign o_const_addr = '0;

    for (genvar k = 0; k < LANES; k++) begin : g_lane_mf
      assign lane_coef[k]  = '0;
      assign lane_const[k] = '0;
      assign lane_mask[k]  = '0;
      assign lane_ev[k]    = '0;
    end
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================
  for (genvar k = 0; k < LANES; k++) begin : g_lane
    // Sample k rides k + 1 registers, alongside the shared feed fields
    score_sample_t sample_r[k+1];

    always_ff @(posedge i_clk) begin
      sample_r[0].x    <= i_feed_x[k];
      sample_r[0].stat <= i_feed_stat[k];
      sample_r[0].pix  <= i_feed_pix[k];
      for (int i = 1; i <= k; i++) begin
        sample_r[i] <= sample_r[i-1];
      end
    end

    ino_score_lane #(
      .DET_BANDS(DET_BANDS),
      .TARGETS  (TARGETS)
    ) u_lane (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_ctl     (ctl_r[k]),
      .i_w       (w_r[k]),
      .i_feed    (feed_r[k]),
      .i_sample  (sample_r[k]),
      .o_d_valid (o_lane_d_valid[k]),
      .o_d       (o_lane_d[k]),
      .o_stat    (o_lane_stat[k]),
      .o_no_stats(o_lane_no_stats[k]),
      .o_pix     (o_lane_pix[k]),
      .o_x       (o_lane_x[k]),
      .i_mf_coef (lane_coef[k]),
      .i_mf_const(lane_const[k]),
      .i_mf_mask (lane_mask[k]),
      .i_mf_ev   (lane_ev[k]),
      .o_mf_f    (o_lane_mf_f[k]),
      .o_mf_mask (o_lane_mf_mask[k]),
      .o_mf_ev   (o_lane_mf_ev[k])
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // W word 0 is in lane 0 at LANE_BASE after the start of a scored slot
  a_w_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_sched.run && i_sched.slot_start && (i_sched.slot != '0)
    && (i_sched.slot <= SLOT_LAST)
    |-> ##LANE_BASE (w_r[0].valid && w_r[0].first));

  // No word is tracked while the tracker is cleared
  a_track_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rd_first_d1_r && rd_d2_r));

  // Reads stay on their schedule cycle
  a_w_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_w_rd |-> i_sched.run && (i_sched.cyc == CYC_W'(o_w_addr)));

  // Line start is slot 0, cycle 0
  a_line_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sched.line_start |-> i_sched.run && i_sched.slot_start && (i_sched.slot == '0));

  // A slot reads the W words of one segment, and each word of the slot
  // returns the exponent that word 0 brought
  a_seg_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n ##1 (o_w_rd && (o_w_addr != '0)) |-> i_seg.score_seg == $past(
      i_seg.score_seg
  ));

  a_exp_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n ##1 (rd_d2_r && !rd_first_d2_r) |-> i_w_exp == $past(
      i_w_exp
  ));

  // Feed bands stay inside the vector
  a_feed_band :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_feed_valid |-> {1'b0, i_feed_band} < 7'(DET_BANDS));

  // A constant read takes a cycle without a mu read of the feed, in a slot
  // that loads pixels, and target k reads word DET_BANDS + k
  if (TARGETS > 0) begin : g_mf_checks
    a_const_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_const_rd |-> ##FEED_OUT_LAT !i_feed_valid);

    a_const_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_const_rd |-> i_sched.run && (i_sched.slot < FEED_SLOTS)
                     && (o_const_addr >= CONST_ADDR_W'(DET_BANDS))
                     && ({1'b0, o_const_addr} < (CONST_ADDR_W + 1)'(DET_BANDS + TARGETS))
                     && (i_sched.cyc == CYC_W'(CONST_CYC) + CYC_W'(o_const_addr)
                                        - CYC_W'(DET_BANDS)));
  end
`endif

endmodule
