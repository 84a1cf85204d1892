// ============================================================================
// ino_record_former.sv : thresholds, pixel records and line summaries
// ============================================================================

module ino_record_former
  import ino_pkg::*;
#(
  parameter int PIXELS    = 1024,
  parameter int DET_BANDS = 64,
  parameter int LANES     = 4,
  parameter int SEGMENTS  = 4,
  parameter int TARGETS   = 0
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  sched_t                        i_sched,
  input  seq_ctx_t                      i_ctx,
  input  seg_sched_t                    i_seg,

  // Score lanes
  input  logic [LANES-1:0]              i_lane_d_valid,
  input  logic [LANES-1:0][D_W-1:0]     i_lane_d,
  input  pix_status_t [LANES-1:0]       i_lane_stat,
  input  logic [LANES-1:0]              i_lane_no_stats,
  input  logic [LANES-1:0]              i_lane_pix,

  // Matched filter by lane, and of the line
  input  logic [LANES-1:0][max2(TARGETS, 1)-1:0][MF_F_W-1:0] i_lane_mf,
  input  logic [LANES-1:0][max2(TARGETS, 1)-1:0]             i_lane_target_valid,
  input  logic [LANES-1:0][max2(TARGETS, 1)-1:0][EV_W-1:0]   i_lane_ev,
  input  mf_ctx_t                                           i_mf_line,

  // Bank status by segment
  input  logic [MAX_SEGMENTS-1:0]       i_seg_valid,
  input  logic [MAX_SEGMENTS-1:0]       i_seg_host,
  input  logic [MAX_SEGMENTS-1:0]       i_seg_stale,
  input  logic [MAX_SEGMENTS-1:0][7:0]  i_seg_window,

  // Event writer
  input  logic [7:0]                    i_rec_dropped,
  output logic                          o_sum_taken,

  // Scatter lanes
  output logic [LANES-1:0]              o_incl_valid,
  output logic [LANES-1:0]              o_incl,

  // Record tap
  output logic                          o_rec_valid,
  output logic [REC_W-1:0]              o_rec_data,
  output logic [11:0]                   o_line_flags
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int SC        = slot_cycles(DET_BANDS, LANES);
  localparam int LANE_W    = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int COUNT_W   = 12;

  // The summary register loads one cycle before the tap cycle, and its
  // trigger is decoded one cycle before that.
  localparam int SUM_TAP   = summary_cycle(PIXELS, DET_BANDS, LANES) - INGEST_LAT;
  localparam int SUM_DET   = SUM_TAP - 2;
  localparam int SUM_SLOT  = SUM_DET / SC;
  localparam int SUM_CYC   = SUM_DET % SC;

  // Lane 0 presents the d of pixel slot s at REC_D_OFF cycles into schedule
  // slot s + 2, where scat_seg names that slot's segment. The d can fall in a
  // later slot, so scat_seg is kept for SEG_LAG slots and taken at that cycle.
  localparam int REC_D_OFF = LANE_BASE + lane_d_cycle(DET_BANDS);
  localparam int SEG_LAG   = REC_D_OFF / SC;
  localparam int SEG_CYC   = REC_D_OFF % SC;

  // Window field weight of a segment outside the active set, above any mask
  localparam int WEIGHT_W    = 4;
  localparam int WEIGHT_NONE = 15;
  localparam int TREE_LEVELS = $clog2(MAX_SEGMENTS);

  // ==========================================================================
  // Line state
  // ==========================================================================
  logic                         line_start_d_r;
  logic [MAX_SEGMENTS-1:0]      host_line_r;
  logic [MAX_SEGMENTS-1:0]      stale_line_r;
  logic [MAX_SEGMENTS-1:0]      zero_line_r;
  logic [MAX_SEGMENTS-1:0]      active_line_r;
  logic [MAX_SEGMENTS-1:0][7:0] window_line_r;
  logic [MAX_SEGMENTS-1:0]      seg_active;
  logic [MAX_SEGMENTS-1:0]      seg_zero;

  // A segment's window counts as empty when its half is invalid, or in the
  // segmented mode when the host loaded it
  always_comb begin
    for (int g = 0; g < MAX_SEGMENTS; g++) begin
      seg_active[g] = (g < SEGMENTS) && (SEGMENT_W'(g) <= i_seg.last_seg);
      seg_zero[g]   = !i_seg_valid[g] || (i_seg.segmented && i_seg_host[g]);
    end
  end

  // Sample bank status after the line start, so a swap there is seen
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_start_d_r <= 1'b0;
      host_line_r    <= '0;
      stale_line_r   <= '0;
      zero_line_r    <= '0;
      active_line_r  <= '0;
      window_line_r  <= '0;
    end else begin
      line_start_d_r <= i_sched.line_start;
      if (line_start_d_r) begin
        host_line_r   <= i_seg_host & seg_active;
        stale_line_r  <= i_seg_stale & seg_active;
        zero_line_r   <= seg_zero | ~seg_active;
        active_line_r <= seg_active;
        for (int g = 0; g < MAX_SEGMENTS; g++) begin
          window_line_r[g] <= (seg_active[g] && !seg_zero[g]) ? i_seg_window[g] : '0;
        end
      end
    end
  end

  // ==========================================================================
  // Segment of the records
  // ==========================================================================
  localparam int HIST_W = (SEG_LAG + 1) * SEGMENT_W;

  logic                 hist_en;
  logic [   HIST_W-1:0] hist_nxt;
  logic [   HIST_W-1:0] hist_r;
  logic [SEGMENT_W-1:0] rec_seg;

  assign hist_en = i_sched.run && (i_sched.cyc == CYC_W'(SEG_CYC));

  if (SEG_LAG == 0) begin : g_hist_now
    assign hist_nxt = i_seg.scat_seg;
  end else begin : g_hist_shift
    assign hist_nxt = {hist_r[HIST_W-SEGMENT_W-1:0], i_seg.scat_seg};
  end

  ino_tmr_reg #(
    .WIDTH      (HIST_W),
    .RESET_VALUE('0)
  ) u_rec_seg (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_en   (hist_en),
    .i_d    (hist_nxt),
    .o_q    (hist_r)
  );

  assign rec_seg = hist_r[HIST_W-1-:SEGMENT_W];

  // ==========================================================================
  // Lane select
  // ==========================================================================
  logic [LANES-1:0][PIX_W-1:0] index_r;

  // An index wraps only on a lane past the last pixel of a partial slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < LANES; k++) begin
        index_r[k] <= PIX_W'(k);
      end
    end else begin
      for (int k = 0; k < LANES; k++) begin
        if (i_sched.line_start) begin
          index_r[k] <= PIX_W'(k);
        end else if (i_lane_d_valid[k]) begin
          index_r[k] <= index_r[k] + PIX_W'(LANES);
        end
      end
    end
  end

  // Lanes are one cycle apart, so at most one presents d in a cycle
  logic                any_valid;
  logic [LANE_W-1:0]   sel_lane;
  logic [D_W-1:0]      sel_d;
  pix_status_t         sel_stat;
  logic                sel_no_stats;
  logic                sel_pix;
  logic [PIX_W-1:0]  sel_index;

  always_comb begin
    any_valid    = |i_lane_d_valid;
    sel_lane     = '0;
    sel_d        = '0;
    sel_stat     = '0;
    sel_no_stats = 1'b0;
    sel_pix      = 1'b0;
    sel_index    = '0;
    for (int k = 0; k < LANES; k++) begin
      if (i_lane_d_valid[k]) begin
        sel_lane     = sel_lane | LANE_W'(k);
        sel_d        = sel_d | i_lane_d[k];
        sel_stat     = sel_stat | i_lane_stat[k];
        sel_no_stats = sel_no_stats | i_lane_no_stats[k];
        sel_pix      = sel_pix | i_lane_pix[k];
        sel_index    = sel_index | index_r[k];
      end
    end
  end

  logic                s1_valid_r;
  logic [LANE_W-1:0]   s1_lane_r;
  logic [D_W-1:0]      s1_d_r;
  pix_status_t         s1_stat_r;
  logic                s1_no_stats_r;
  logic                s1_pix_r;
  logic [PIX_W-1:0]  s1_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= any_valid;
    end
    s1_lane_r     <= sel_lane;
    s1_d_r        <= sel_d;
    s1_stat_r     <= sel_stat;
    s1_no_stats_r <= sel_no_stats;
    s1_pix_r      <= sel_pix;
    s1_index_r    <= sel_index;
  end

  // ==========================================================================
  // Thresholds
  // ==========================================================================
  logic s1_rx_flag;
  logic s1_mf_over;
  logic s1_flag;
  logic s1_over;
  logic s1_incl;
  logic s1_excl;

  always_comb begin
    s1_rx_flag = s1_pix_r & (s1_d_r >= i_ctx.line.flag_thr) & ~s1_stat_r.masked;
    s1_over    = (~s1_no_stats_r & (s1_d_r >= i_ctx.line.excl_thr)) | s1_mf_over;
    s1_incl    = s1_pix_r & ~(s1_stat_r.sat | s1_stat_r.masked | s1_stat_r.uncorr | s1_over);
    s1_excl    = ~s1_incl;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_incl_valid <= '0;
      o_incl       <= '0;
    end else begin
      for (int k = 0; k < LANES; k++) begin
        o_incl_valid[k] <= s1_valid_r & (s1_lane_r == LANE_W'(k));
        o_incl[k]       <= s1_valid_r & (s1_lane_r == LANE_W'(k)) & s1_incl;
      end
    end
  end

  // ==========================================================================
  // Pixel record
  // ==========================================================================
  logic                s2_flag_r;
  rec_status_t         s2_status_r;
  logic [PIX_W-1:0]    s2_index_r;
  logic                s3_flag_r;
  rec_status_t         s3_status_r;
  logic [PIX_W-1:0]    s3_index_r;
  logic [31:0]         score;
  logic                s1_stale;
  logic                s1_host;

  assign s1_stale = stale_line_r[rec_seg];
  assign s1_host  = host_line_r[rec_seg] & ~s1_no_stats_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_flag_r <= 1'b0;
      s3_flag_r <= 1'b0;
    end else begin
      s2_flag_r <= s1_valid_r & s1_flag;
      s3_flag_r <= s2_flag_r;
    end
    s2_status_r.sat      <= s1_stat_r.sat;
    s2_status_r.uncorr   <= s1_stat_r.uncorr;
    s2_status_r.no_stats <= s1_no_stats_r;
    s2_status_r.stale    <= s1_stale;
    s2_status_r.host     <= s1_host;
    s2_index_r           <= s1_index_r;
    s3_status_r          <= s2_status_r;
    s3_index_r           <= s2_index_r;
  end

  // The converter takes d straight from the lane select and spends its three
  // stages alongside s1 to s3.
  ino_fp32_conv #(
    .IN_W(D_W),
    .FRAC(D_FRAC)
  ) u_score (
    .i_clk  (i_clk),
    .i_value(sel_d),
    .o_float(score)
  );

  rec_pixel_t pixel_rec;

  always_comb begin
    pixel_rec.rtype    = REC_PIXEL;
    pixel_rec.line_low = i_ctx.line_num[13:0];
    pixel_rec.status   = s3_status_r;
    pixel_rec.pixel    = s3_index_r;
    pixel_rec.score    = score;
    pixel_rec.time_tag = i_ctx.line.time_tag;
  end

  // ==========================================================================
  // Matched filter
  // ==========================================================================
  logic [REC_W-1:0] flag_rec;

  if (TARGETS == 0) begin : g_rx_only
    logic unused_mf;

    assign s1_flag    = s1_rx_flag;
    assign s1_mf_over = 1'b0;
    assign flag_rec   = pixel_rec;
    assign unused_mf  = ^{i_lane_mf, i_lane_target_valid, i_lane_ev, i_mf_line};
  end else begin : g_mf
    // Lane select
    logic [TARGETS-1:0][MF_F_W-1:0] sel_mf;
    logic [TARGETS-1:0][EV_W-1:0]   sel_ev;
    logic [TARGETS-1:0]             sel_target_valid;

    always_comb begin
      sel_mf           = '0;
      sel_ev           = '0;
      sel_target_valid = '0;
      for (int k = 0; k < LANES; k++) begin
        if (i_lane_d_valid[k]) begin
          sel_mf           = sel_mf | i_lane_mf[k];
          sel_ev           = sel_ev | i_lane_ev[k];
          sel_target_valid = sel_target_valid | i_lane_target_valid[k];
        end
      end
    end

    logic [TARGETS-1:0] s1_target_valid_r;

    always_ff @(posedge i_clk) begin
      s1_target_valid_r <= sel_target_valid;
    end

    // Threshold compares in s1, order keys at s2, binary32 at s3
    logic [TARGETS-1:0]               over;
    logic [TARGETS-1:0]               excl_over;
    logic [TARGETS-1:0][MF_KEY_W-1:0] key;
    logic [TARGETS-1:0][31:0]         value_float;

    for (genvar t = 0; t < TARGETS; t++) begin : g_target
      ino_mf_target u_target (
        .i_clk      (i_clk),
        .i_value    (sel_mf[t]),
        .i_exp      (sel_ev[t]),
        .i_thr      (i_mf_line.thr[t]),
        .i_excl_thr (i_mf_line.excl_thr[t]),
        .o_over     (over[t]),
        .o_excl_over(excl_over[t]),
        .o_key      (key[t]),
        .o_float    (value_float[t])
      );
    end

    if (TARGETS < MAX_TARGETS) begin : g_thr_unused
      logic unused_thr;

      assign unused_thr = ^{i_mf_line.thr[MAX_TARGETS-1:TARGETS],
                            i_mf_line.excl_thr[MAX_TARGETS-1:TARGETS]};
    end

    // Decisions
    logic               rx_on;
    logic               mf_on;
    logic [TARGETS-1:0] s1_pass;
    logic               s1_hit;

    always_comb begin
      rx_on      = i_mf_line.detect != DETECT_MF;
      mf_on      = i_mf_line.detect != DETECT_RX;
      s1_pass    = {TARGETS{mf_on & s1_pix_r & ~s1_stat_r.masked}} & s1_target_valid_r & over;
      s1_hit     = |s1_pass;
      s1_mf_over = mf_on & (|(s1_target_valid_r & excl_over));
    end

    assign s1_flag = s1_hit | (rx_on & s1_rx_flag);

    // Best target: the largest f_k, the lowest k on a tie
    logic               s2_target_r;
    logic               s3_target_r;
    logic [TARGETS-1:0] s2_pass_r;
    logic [TARGETS-1:0] s3_win_r;
    logic [TARGETS-1:0] win;

    always_comb begin
      for (int k = 0; k < TARGETS; k++) begin
        win[k] = s2_pass_r[k];
        for (int j = 0; j < TARGETS; j++) begin
          if (j < k && s2_pass_r[j] && (key[j] >= key[k])) begin
            win[k] = 1'b0;
          end
          if (j > k && s2_pass_r[j] && (key[j] > key[k])) begin
            win[k] = 1'b0;
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        s2_target_r <= 1'b0;
        s3_target_r <= 1'b0;
      end else begin
        s2_target_r <= s1_valid_r & s1_hit;
        s3_target_r <= s2_target_r;
      end
      s2_pass_r <= s1_pass;
      s3_win_r  <= win;
    end

    // Target record
    logic [TARGET_W-1:0] target_index;
    logic [31:0]         target_float;
    rec_target_t         target_rec;

    always_comb begin
      target_index = '0;
      target_float = '0;
      for (int k = 0; k < TARGETS; k++) begin
        if (s3_win_r[k]) begin
          target_index = target_index | TARGET_W'(k);
          target_float = target_float | value_float[k];
        end
      end
    end

    always_comb begin
      target_rec.rtype    = REC_TARGET;
      target_rec.line_low = i_ctx.line_num[10:0];
      target_rec.target   = target_index;
      target_rec.status   = s3_status_r;
      target_rec.pixel    = s3_index_r;
      target_rec.score    = target_float;
      target_rec.time_tag = i_ctx.line.time_tag;
    end

    assign flag_rec = s3_target_r ? target_rec : pixel_rec;
  end

  // ==========================================================================
  // Line counts
  // ==========================================================================
  logic [COUNT_W-1:0]  flagged_r;
  logic [COUNT_W-1:0]  excluded_r;
  logic [COUNT_W-1:0]  saturated_r;
  logic                any_no_stats_r;
  logic                any_host_r;
  logic                s1_exists;

  assign s1_exists = s1_valid_r & s1_pix_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flagged_r      <= '0;
      excluded_r     <= '0;
      saturated_r    <= '0;
      any_no_stats_r <= 1'b0;
      any_host_r     <= 1'b0;
    end else if (i_sched.line_start) begin
      flagged_r      <= '0;
      excluded_r     <= '0;
      saturated_r    <= '0;
      any_no_stats_r <= 1'b0;
      any_host_r     <= 1'b0;
    end else if (s1_exists) begin
      flagged_r      <= flagged_r + COUNT_W'(s1_flag);
      excluded_r     <= excluded_r + COUNT_W'(s1_excl);
      saturated_r    <= saturated_r + COUNT_W'(s1_stat_r.sat);
      any_no_stats_r <= any_no_stats_r | s1_no_stats_r;
      any_host_r     <= any_host_r | s1_host;
    end
  end

  // ==========================================================================
  // Summary window field
  // ==========================================================================
  // The mask with the fewest blocks wins, the lower segment on a tie. The
  // pick is a registered tree, node n taking the lighter of nodes 2n and
  // 2n + 1, with segment g at leaf MAX_SEGMENTS + g. It settles PICK_CYCLES
  // after the line start, long before the summary.
  typedef struct packed {
    logic [WEIGHT_W-1:0] weight;
    logic [7:0]          window;
  } window_pick_t;

  localparam int PICK_NODES  = 2 * MAX_SEGMENTS;
  localparam int PICK_CYCLES = TREE_LEVELS + 3;

  window_pick_t pick_r      [1:PICK_NODES-1];
  logic         stale_any_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 1; n < PICK_NODES; n++) begin
        pick_r[n] <= '0;
      end
      stale_any_r <= 1'b0;
    end else begin
      for (int n = 1; n < MAX_SEGMENTS; n++) begin
        if (pick_r[2*n+1].weight < pick_r[2*n].weight) begin
          pick_r[n] <= pick_r[2*n+1];
        end else begin
          pick_r[n] <= pick_r[2*n];
        end
      end
      for (int g = 0; g < MAX_SEGMENTS; g++) begin
        pick_r[MAX_SEGMENTS+g].window <= window_line_r[g];
        if (!active_line_r[g]) begin
          pick_r[MAX_SEGMENTS+g].weight <= WEIGHT_W'(WEIGHT_NONE);
        end else if (zero_line_r[g]) begin
          pick_r[MAX_SEGMENTS+g].weight <= '0;
        end else begin
          pick_r[MAX_SEGMENTS+g].weight <= WEIGHT_W'($countones(window_line_r[g]));
        end
      end
      stale_any_r <= |stale_line_r;
    end
  end

  // ==========================================================================
  // Summary
  // ==========================================================================
  logic          sum_form_r;
  logic          sum_valid_r;
  rec_summary_t  sum_rec_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_form_r  <= 1'b0;
      sum_valid_r <= 1'b0;
      sum_rec_r   <= '0;
    end else begin
      sum_form_r  <= i_sched.run && (i_sched.slot == SLOT_W'(SUM_SLOT))
                     && (i_sched.cyc == CYC_W'(SUM_CYC));
      sum_valid_r <= sum_form_r;
      if (sum_form_r) begin
        sum_rec_r.rtype           <= REC_SUMMARY;
        sum_rec_r.line_low        <= i_ctx.line_num[6:0];
        sum_rec_r.status.no_stats <= any_no_stats_r;
        sum_rec_r.status.stale    <= stale_any_r;
        sum_rec_r.status.host     <= any_host_r;
        sum_rec_r.dropped         <= i_rec_dropped;
        sum_rec_r.window          <= pick_r[1].window;
        sum_rec_r.saturated       <= saturated_r;
        sum_rec_r.excluded        <= excluded_r;
        sum_rec_r.flagged         <= flagged_r;
        sum_rec_r.time_tag        <= i_ctx.line.time_tag;
      end
    end
  end

  assign o_sum_taken  = sum_form_r;
  assign o_line_flags = sum_rec_r.flagged;

  // ==========================================================================
  // Record tap
  // ==========================================================================
  always_comb begin
    o_rec_valid = s3_flag_r | sum_valid_r;
    if (sum_valid_r) begin
      o_rec_data = sum_rec_r;
    end else if (s3_flag_r) begin
      o_rec_data = flag_rec;
    end else begin
      o_rec_data = '0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (SEGMENTS < 1 || SEGMENTS > MAX_SEGMENTS) begin : g_segments_range
    $error("SEGMENTS %0d outside 1 to %0d", SEGMENTS, MAX_SEGMENTS);
  end

  if (TARGETS < 0 || TARGETS > MAX_TARGETS) begin : g_targets_range
    $error("TARGETS %0d outside 0 to %0d", TARGETS, MAX_TARGETS);
  end

  if (SUM_DET < PICK_CYCLES + 2) begin : g_pick_late
    $error("summary at cycle %0d comes before the window pick settles", SUM_DET);
  end

`ifndef SYNTHESIS
  a_one_lane : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(i_lane_d_valid))
  else $error("two lanes present d in one cycle");

  a_one_record : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(s3_flag_r && sum_valid_r))
  else $error("pixel record and summary in one cycle");

  a_record_cycle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n [*RECF_LAT] ##1 s3_flag_r |-> $past(any_valid, RECF_LAT))
  else $error("pixel record not RECF_LAT after its d");

  a_incl_cycle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n [*EXCL_LAT] ##1 (|o_incl_valid) |-> $past(any_valid, EXCL_LAT))
  else $error("include decision not EXCL_LAT after its d");

  a_summary_after_pixels : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sum_form_r |-> !any_valid && !s1_valid_r)
  else $error("summary formed while a pixel is in flight");

  // Every record belongs to an active segment, and the lanes of a slot
  // share one
  a_rec_seg_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> active_line_r[rec_seg])
  else $error("record of segment %0d outside the active segments", rec_seg);

  a_rec_seg_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n ##1 (s1_valid_r && (s1_lane_r != '0)) |-> rec_seg == $past(
      rec_seg
  ))
  else $error("segment changed inside a slot");

  logic [SEGMENT_W-1:0] seen_seg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_sched.line_start) begin
      seen_seg_r <= '0;
    end else if (s1_valid_r) begin
      seen_seg_r <= rec_seg;
    end
  end

  // Segments follow each other across the line, one step at a slot
  a_rec_seg_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r |-> (rec_seg == seen_seg_r) || (rec_seg == seen_seg_r + 1'b1))
  else $error("record segment %0d after segment %0d", rec_seg, seen_seg_r);

  if (TARGETS > 0) begin : g_mf_checks
    // A valid target comes with an exponent in range
    for (genvar t = 0; t < TARGETS; t++) begin : g_exp
      a_exp_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        any_valid && g_mf.sel_target_valid[t]
        |-> ($signed(g_mf.sel_ev[t]) >= $signed(EV_W'(EV_MIN)))
        && ($signed(g_mf.sel_ev[t]) <= $signed(EV_W'(EV_MAX))))
      else $error("target %0d valid with exponent %0d", t, $signed(g_mf.sel_ev[t]));
    end

    a_one_target :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      g_mf.s3_target_r |-> $onehot(g_mf.s3_win_r) && s3_flag_r)
    else $error("target record without exactly one best target");
  end
`endif

endmodule
