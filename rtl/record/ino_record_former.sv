// ============================================================================
// ino_record_former.sv : thresholds, pixel records and line summaries
// ============================================================================

module ino_record_former
  import ino_pkg::*;
#(
  parameter int PIXELS    = 1024,
  parameter int DET_BANDS = 64,
  parameter int LANES     = 4
) (
  input  logic                        i_clk,
  input  logic                        i_rst_n,
  input  sched_t                      i_sched,
  input  seq_ctx_t                    i_ctx,

  // Score lanes
  input  logic [LANES-1:0]            i_lane_d_valid,
  input  logic [LANES-1:0][D_W-1:0]   i_lane_d,
  input  pix_status_t [LANES-1:0]     i_lane_stat,
  input  logic [LANES-1:0]            i_lane_no_stats,
  input  logic [LANES-1:0]            i_lane_pix,

  // Bank status
  input  logic                        i_active_host,
  input  logic                        i_active_stale,
  input  logic [7:0]                  i_active_window,

  // Event writer
  input  logic [7:0]                  i_rec_dropped,
  output logic                        o_sum_taken,

  // Scatter lanes
  output logic [LANES-1:0]            o_incl_valid,
  output logic [LANES-1:0]            o_incl,

  // Record tap
  output logic                        o_rec_valid,
  output logic [REC_W-1:0]            o_rec_data,
  output logic [11:0]                 o_line_flags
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

  // ==========================================================================
  // Line state
  // ==========================================================================
  logic                   line_start_d_r;
  logic                   host_line_r;
  logic                   stale_line_r;
  logic [7:0]             window_line_r;

  // Sample bank status after the line start, so a swap there is seen
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_start_d_r <= 1'b0;
      host_line_r    <= 1'b0;
      stale_line_r   <= 1'b0;
      window_line_r  <= '0;
    end else begin
      line_start_d_r <= i_sched.line_start;
      if (line_start_d_r) begin
        host_line_r   <= i_active_host;
        stale_line_r  <= i_active_stale;
        window_line_r <= i_active_window;
      end
    end
  end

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
  logic s1_flag;
  logic s1_over;
  logic s1_incl;
  logic s1_excl;

  always_comb begin
    s1_flag = s1_pix_r & (s1_d_r >= i_ctx.line.flag_thr) & ~s1_stat_r.masked;
    s1_over = ~s1_no_stats_r & (s1_d_r >= i_ctx.line.excl_thr);
    s1_incl = s1_pix_r & ~(s1_stat_r.sat | s1_stat_r.masked | s1_stat_r.uncorr | s1_over);
    s1_excl = ~s1_incl;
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
    s2_status_r.stale    <= stale_line_r;
    s2_status_r.host     <= host_line_r & ~s1_no_stats_r;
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
      any_host_r     <= any_host_r | (host_line_r & ~s1_no_stats_r);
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
        sum_rec_r.status.stale    <= stale_line_r;
        sum_rec_r.status.host     <= any_host_r;
        sum_rec_r.dropped         <= i_rec_dropped;
        sum_rec_r.window          <= window_line_r;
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
      o_rec_data = pixel_rec;
    end else begin
      o_rec_data = '0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_one_lane : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(i_lane_d_valid))
  else $error("two lanes present d in one cycle");

  a_one_record : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(s3_flag_r && sum_valid_r))
  else $error("pixel record and summary in one cycle");

  a_record_cycle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s3_flag_r |-> $past(any_valid, RECF_LAT))
  else $error("pixel record not RECF_LAT after its d");

  a_incl_cycle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|o_incl_valid) |-> $past(any_valid, EXCL_LAT))
  else $error("include decision not EXCL_LAT after its d");

  a_summary_after_pixels : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sum_form_r |-> !any_valid && !s1_valid_r)
  else $error("summary formed while a pixel is in flight");

endmodule
