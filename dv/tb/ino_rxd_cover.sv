// ============================================================================
// ino_rxd_cover.sv : functional cover points of the top level
// ============================================================================

module ino_rxd_cover
  import ino_pkg::*;
#(
    parameter int PIXELS     = 16,
    parameter int LANES      = 4,
    parameter int FIFO_WORDS = 256,
    parameter int N_EVT      = 1,
    parameter int COUNT_W    = 9,
    parameter int SEGMENTS   = 1,
    parameter int ENTRIES    = 4
) (
    input logic                  i_clk,
    input logic                  i_rst_n,

    // Memory error events of every source
    input edac_evt_t [N_EVT-1:0] i_evt,

    // Host mode and banks
    input logic                  i_host_mode,
    input logic                  i_upload_open,
    input logic                  i_bank_pending,

    // Event FIFO and memory port
    input logic [COUNT_W-1:0]    i_fifo_words,
    input logic                  i_fifo_full,
    input logic                  i_fifo_drop,
    input logic                  i_ring_wait,
    input logic                  i_awvalid,
    input logic                  i_awready,
    input logic                  i_wvalid,
    input logic                  i_wready,
    input logic                  i_bvalid,
    input logic                  i_bready,
    input logic [1:0]            i_bresp,

    // Ingest
    input logic                  i_bin_valid,
    input bandmap_entry_t        i_bin_entry,
    input logic                  i_line_acc,
    input logic                  i_drop_short,
    input logic                  i_drop_long,
    input logic                  i_drop_overrun,
    input logic                  i_first_beat,
    input logic                  i_cmd_write,
    input logic [31:0]           i_cmd_data,
    input logic                  i_bandmap_commit,
    input logic                  i_mask_commit,
    input logic                  i_bandmap_refused,
    input logic                  i_mask_refused,
    input logic                  i_bandmap_busy,
    input logic                  i_mask_busy,
    input host_rsp_t             i_bandmap_rsp,
    input host_rsp_t             i_mask_rsp,
    input seq_ctx_t              i_ctx,

    // Records
    input logic                  i_rec_valid,
    input logic [REC_W-1:0]      i_rec_data,

    // Segments
    input logic                             i_line_start,
    input seg_sched_t                       i_seg,
    input logic [MAX_SEGMENTS-1:0]          i_seg_bank,
    input ino_factor_pkg::fact_outcome_e    i_fact_outcome,
    input logic [SEGMENT_W-1:0]             i_fact_seg,
    input logic                             i_fact_segmented,
    input logic                             i_upload_end,
    input logic [SEGMENT_W-1:0]             i_upload_seg,
    input logic                             i_upload_seg_write,
    input logic                             i_upload_seg_refused,
    input ring_entry_t [ENTRIES-1:0]        i_ring_entry,
    input logic [ENTRIES-1:0][SEGMENTS-1:0] i_ring_dead,
    input logic                             i_ring_segmented
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int ERR_KINDS = 3;
  localparam int ERR_CORR  = 0;
  localparam int ERR_DBL   = 1;
  localparam int ERR_LOST  = 2;

  localparam bit PIXELS_ODD = ((PIXELS / 4) & (PIXELS / 4 - 1)) != 0;

  // CMD commit bits of the interface's register map
  localparam int CMD_BANDMAP_COMMIT = 1;
  localparam int CMD_MASK_COMMIT    = 2;

  localparam logic [MAX_SEGMENTS-1:0] ALL_SEGMENTS = MAX_SEGMENTS'((1 << SEGMENTS) - 1);

  // ==========================================================================
  // Error kinds per memory kind
  // ==========================================================================
  logic [MEM_KINDS-1:0][ERR_KINDS-1:0] err_hit;

  always_comb begin
    err_hit = '0;
    for (int s = 0; s < N_EVT; s++) begin
      if (i_evt[s].valid && int'(i_evt[s].mem) < MEM_KINDS) begin
        if (i_evt[s].dbl) begin
          err_hit[i_evt[s].mem][ERR_DBL] = 1'b1;
        end else if (i_evt[s].lost) begin
          err_hit[i_evt[s].mem][ERR_LOST] = 1'b1;
        end else begin
          err_hit[i_evt[s].mem][ERR_CORR] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // History
  // ==========================================================================
  logic host_mode_r;
  logic upload_open_r;
  logic bank_pending_r;
  logic short_seen_r;
  logic line_seen_r;
  logic [MAX_SEGMENTS-1:0] seg_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_mode_r    <= 1'b0;
      upload_open_r  <= 1'b0;
      bank_pending_r <= 1'b0;
      short_seen_r   <= 1'b0;
      line_seen_r    <= 1'b0;
      seg_bank_r     <= '0;
    end else begin
      host_mode_r    <= i_host_mode;
      upload_open_r  <= i_upload_open;
      bank_pending_r <= i_bank_pending;
      if (i_drop_short) begin
        short_seen_r <= 1'b1;
      end else if (i_line_acc || i_drop_long || i_drop_overrun) begin
        short_seen_r <= 1'b0;
      end
      if (i_line_acc) begin
        line_seen_r <= 1'b1;
      end
      seg_bank_r <= i_seg_bank;
    end
  end

  // ==========================================================================
  // Derived events
  // ==========================================================================
  logic      backpressure;
  rec_pixel_t   pixel_rec;
  rec_summary_t summary_rec;
  logic      pixel_valid;
  logic      summary_valid;

  assign backpressure  = (i_awvalid && !i_awready) || (i_wvalid && !i_wready);
  assign pixel_rec     = rec_pixel_t'(i_rec_data);
  assign summary_rec   = rec_summary_t'(i_rec_data);
  assign pixel_valid   = i_rec_valid && (pixel_rec.rtype == REC_PIXEL);
  assign summary_valid = i_rec_valid && (summary_rec.rtype == REC_SUMMARY);

  // ==========================================================================
  // Segment events
  // ==========================================================================
  logic                    upper_run;
  logic [MAX_SEGMENTS-1:0] active_segments;
  logic [MAX_SEGMENTS-1:0] swapped;
  logic                    region_dead_alone;

  assign upper_run       = i_fact_segmented && (i_fact_seg != '0);
  assign active_segments = i_ctx.line.segmented ? ALL_SEGMENTS : MAX_SEGMENTS'(1);

  // The bank select output is registered, so a swap shows one cycle after
  // the line start that decides it
  assign swapped = (i_seg_bank ^ seg_bank_r) & active_segments;

  always_comb begin
    region_dead_alone = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (i_ring_segmented && (i_ring_entry[e].state == ENTRY_COMPLETE)
          && $onehot(i_ring_dead[e])) begin
        region_dead_alone = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Error kind by memory kind, one statement each because the coverage
  // data merges the points of a generate loop
  c_err_rowacc_corr    : cover property (err_hit[MEM_ROWACC][ERR_CORR]);
  c_err_rowacc_dbl     : cover property (err_hit[MEM_ROWACC][ERR_DBL]);
  c_err_rowacc_lost    : cover property (err_hit[MEM_ROWACC][ERR_LOST]);
  c_err_transp_corr    : cover property (err_hit[MEM_TRANSP][ERR_CORR]);
  c_err_transp_dbl     : cover property (err_hit[MEM_TRANSP][ERR_DBL]);
  c_err_transp_lost    : cover property (err_hit[MEM_TRANSP][ERR_LOST]);
  c_err_ring_corr      : cover property (err_hit[MEM_RING][ERR_CORR]);
  c_err_ring_dbl       : cover property (err_hit[MEM_RING][ERR_DBL]);
  c_err_ring_lost      : cover property (err_hit[MEM_RING][ERR_LOST]);
  c_err_wbank_corr     : cover property (err_hit[MEM_WBANK][ERR_CORR]);
  c_err_wbank_dbl      : cover property (err_hit[MEM_WBANK][ERR_DBL]);
  c_err_wbank_lost     : cover property (err_hit[MEM_WBANK][ERR_LOST]);
  c_err_mubank_corr    : cover property (err_hit[MEM_MUBANK][ERR_CORR]);
  c_err_mubank_dbl     : cover property (err_hit[MEM_MUBANK][ERR_DBL]);
  c_err_mubank_lost    : cover property (err_hit[MEM_MUBANK][ERR_LOST]);
  c_err_work_corr      : cover property (err_hit[MEM_WORK][ERR_CORR]);
  c_err_work_dbl       : cover property (err_hit[MEM_WORK][ERR_DBL]);
  c_err_work_lost      : cover property (err_hit[MEM_WORK][ERR_LOST]);
  c_err_fifo_corr      : cover property (err_hit[MEM_FIFO][ERR_CORR]);
  c_err_fifo_dbl       : cover property (err_hit[MEM_FIFO][ERR_DBL]);
  c_err_fifo_lost      : cover property (err_hit[MEM_FIFO][ERR_LOST]);
  c_err_bandmap_corr   : cover property (err_hit[MEM_BANDMAP][ERR_CORR]);
  c_err_bandmap_dbl    : cover property (err_hit[MEM_BANDMAP][ERR_DBL]);
  c_err_bandmap_lost   : cover property (err_hit[MEM_BANDMAP][ERR_LOST]);
  c_err_mask_corr      : cover property (err_hit[MEM_MASK][ERR_CORR]);
  c_err_mask_dbl       : cover property (err_hit[MEM_MASK][ERR_DBL]);
  c_err_mask_lost      : cover property (err_hit[MEM_MASK][ERR_LOST]);

  // Host mode
  c_host_mode_set          : cover property (i_host_mode && !host_mode_r);
  c_host_mode_clear        : cover property (!i_host_mode && host_mode_r);
  c_host_mode_clear_upload : cover property (!i_host_mode && host_mode_r && i_upload_open);

  // Event FIFO under backpressure
  c_fifo_empty : cover property (backpressure && (i_fifo_words == '0));
  c_fifo_half  : cover property (backpressure && (int'(i_fifo_words) == FIFO_WORDS / 2));
  c_fifo_full  : cover property (backpressure && i_fifo_full);
  c_fifo_drop  : cover property (i_fifo_drop);

  // Bin widths
  c_bin_1_bands : cover property (i_bin_valid && (i_bin_entry.width_m1 == 2'd0));
  c_bin_2_bands : cover property (i_bin_valid && (i_bin_entry.width_m1 == 2'd1));
  c_bin_3_bands : cover property (i_bin_valid && (i_bin_entry.width_m1 == 2'd2));
  c_bin_4_bands : cover property (i_bin_valid && (i_bin_entry.width_m1 == 2'd3));

  // Line framing
  c_line_good    : cover property (i_line_acc);
  c_line_short   : cover property (i_drop_short);
  c_line_long    : cover property (i_drop_long);
  c_line_overrun : cover property (i_drop_overrun);

  // Record status bits
  c_pixel_sat        : cover property (pixel_valid && pixel_rec.status.sat);
  c_pixel_uncorr     : cover property (pixel_valid && pixel_rec.status.uncorr);
  c_pixel_no_stats   : cover property (pixel_valid && pixel_rec.status.no_stats);
  c_pixel_stale      : cover property (pixel_valid && pixel_rec.status.stale);
  c_pixel_host       : cover property (pixel_valid && pixel_rec.status.host);
  c_summary_no_stats : cover property (summary_valid && summary_rec.status.no_stats);
  c_summary_stale    : cover property (summary_valid && summary_rec.status.stale);
  c_summary_host     : cover property (summary_valid && summary_rec.status.host);

  // Scenarios of the test plan
  c_plan_ring_dbl_at_swap     : cover property (
      err_hit[MEM_RING][ERR_DBL] && i_ctx.block_first && (i_ctx.line_in_block == '0));
  c_plan_short_then_good      : cover property (i_line_acc && short_seen_r);
  c_plan_ring_and_fifo_full   : cover property (i_ring_wait && i_fifo_full);
  c_plan_bandmap_midstream    : cover property (i_bandmap_commit && line_seen_r);
  // The upload's first write clears the pending flag in the cycle the
  // upload opens, so the flag is taken from the cycle before.
  c_plan_upload_while_pending : cover property (
      i_upload_open && !upload_open_r && bank_pending_r);
  c_plan_write_refused_busy   : cover property (
      (i_bandmap_rsp.ack && i_bandmap_rsp.err && i_bandmap_busy)
      || (i_mask_rsp.ack && i_mask_rsp.err && i_mask_busy));
  c_plan_commit_refused       : cover property (i_bandmap_refused || i_mask_refused);
  // The commit is the host's CMD write, accepted in the first beat's
  // cycle. The command reaches the tables a few cycles after the write.
  c_plan_commit_at_first_beat : cover property (
      i_cmd_write && (i_cmd_data[CMD_BANDMAP_COMMIT] || i_cmd_data[CMD_MASK_COMMIT])
      && i_first_beat);
  c_plan_pixels_odd           : cover property (PIXELS_ODD && i_line_acc);
  c_plan_lanes7               : cover property ((LANES == 7) && i_line_acc);
  c_plan_axi_error            : cover property (i_bvalid && i_bready && (i_bresp != 2'b00));

  // Run outcomes of a segment above 0
  c_seg_run_good        : cover property (
      upper_run && (i_fact_outcome == ino_factor_pkg::OUTCOME_GOOD));
  c_seg_run_low_count   : cover property (
      upper_run && (i_fact_outcome == ino_factor_pkg::OUTCOME_LOW));
  c_seg_run_pivot_range : cover property (
      upper_run && ((i_fact_outcome == ino_factor_pkg::OUTCOME_PIVOT)
                    || (i_fact_outcome == ino_factor_pkg::OUTCOME_RANGE)));
  c_seg_run_abort       : cover property (
      upper_run && (i_fact_outcome == ino_factor_pkg::OUTCOME_ABORT));

  // Segment restarts, changes of mode and swaps
  c_seg_restart         : cover property (i_line_start && (i_seg.seg_restart != '0));
  c_seg_mode_segmented  : cover property (
      i_line_start && i_ctx.line.mode_change && i_ctx.line.segmented);
  c_seg_mode_global     : cover property (
      i_line_start && i_ctx.line.mode_change && !i_ctx.line.segmented);
  c_seg_swap_alone      : cover property (
      i_ctx.line.segmented && (swapped != '0) && ((~swapped & active_segments) != '0));

  // Uploads by segment
  c_seg_upload_upper    : cover property (i_upload_end && (i_upload_seg != '0));
  c_seg_select_range    : cover property (
      i_upload_seg_write && i_upload_seg_refused && !i_upload_open);
  c_seg_select_open     : cover property (
      i_upload_seg_write && i_upload_seg_refused && i_upload_open);

  // Ring regions
  c_seg_region_dead     : cover property (region_dead_alone);

endmodule

bind ino_rxd_top ino_rxd_cover #(
    .PIXELS    (PIXELS),
    .LANES     (LANES),
    .FIFO_WORDS(FIFO_WORDS),
    .N_EVT     (N_EVT),
    .COUNT_W   ($clog2(FIFO_WORDS) + 1),
    .SEGMENTS  (SEGMENTS),
    .ENTRIES   (RING_ENTRIES)
) u_cover (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_evt            (evt_all),
    .i_host_mode      (cfg_host_mode),
    .i_upload_open    (upload_open),
    .i_bank_pending   (bank_pending),
    .i_fifo_words     (u_writer.u_fifo.ram_words_r),
    .i_fifo_full      (u_writer.u_fifo.ram_full),
    .i_fifo_drop      (rec_drop_full),
    .i_ring_wait      (writer_wait),
    .i_awvalid        (o_m_axi_awvalid),
    .i_awready        (i_m_axi_awready),
    .i_wvalid         (o_m_axi_wvalid),
    .i_wready         (i_m_axi_wready),
    .i_bvalid         (i_m_axi_bvalid),
    .i_bready         (o_m_axi_bready),
    .i_bresp          (i_m_axi_bresp),
    .i_bin_valid      (u_ingest.bm_rd_valid),
    .i_bin_entry      (u_ingest.bm_rd_data),
    .i_line_acc       (line_acc),
    .i_drop_short     (drop_short),
    .i_drop_long      (drop_long),
    .i_drop_overrun   (drop_overrun),
    .i_first_beat     (i_s_axis_tvalid && o_s_axis_tready && i_s_axis_tuser[0]),
    .i_cmd_write      (i_s_axil_awvalid && o_s_axil_awready && i_s_axil_wvalid
                       && o_s_axil_wready && (i_s_axil_awaddr == 16'h0024)),
    .i_cmd_data       (i_s_axil_wdata),
    .i_bandmap_commit (cmd_bandmap_commit),
    .i_mask_commit    (cmd_mask_commit),
    .i_bandmap_refused(bandmap_refused),
    .i_mask_refused   (u_ingest.u_mask.o_refused),
    .i_bandmap_busy   (bandmap_busy),
    .i_mask_busy      (mask_busy),
    .i_bandmap_rsp    (bandmap_rsp),
    .i_mask_rsp       (mask_rsp),
    .i_ctx            (seq_ctx),
    .i_rec_valid      (rec_valid),
    .i_rec_data       (rec_data),
    .i_line_start     (sched.line_start),
    .i_seg            (seg),
    .i_seg_bank       (seg_bank),
    .i_fact_outcome   (fact_outcome),
    .i_fact_seg       (fact_seg),
    .i_fact_segmented (u_factor.tag_r.segmented),
    .i_upload_end     (u_coef.upload_end),
    .i_upload_seg     (u_coef.upload_seg_r),
    .i_upload_seg_write(u_regs.u_config.wr_local
                        && (u_regs.u_config.aw_addr_r == ino_regs_pkg::REG_UPLOAD_SEG)),
    .i_upload_seg_refused(u_regs.u_config.upload_seg_refused),
    .i_ring_entry     (u_ring.entry_r),
    .i_ring_dead      (u_ring.dead_r),
    .i_ring_segmented (u_ring.segmented)
);
