// ============================================================================
// ino_rxd_top.sv : Inowroclaw-RXD anomaly flagger top level
// ============================================================================

module ino_rxd_top
  import ino_pkg::*;
#(
  parameter int PIXELS        = 1024,
  parameter int IN_BANDS      = 256,
  parameter int DET_BANDS     = 64,
  parameter int LANES         = 4,
  parameter int BLOCK_LINES   = 8,
  parameter int WINDOW_BLOCKS = 8,
  parameter int FIFO_WORDS    = 256,
  parameter int SEGMENTS      = 4
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  // Sensor stream
  input  logic [BEAT_W-1:0]      i_s_axis_tdata,
  input  logic                   i_s_axis_tvalid,
  output logic                   o_s_axis_tready,
  input  logic                   i_s_axis_tlast,
  input  logic [0:0]             i_s_axis_tuser,
  input  logic [TIME_W-1:0]      i_time_tag,

  // Register port
  input  logic [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
  input  logic [2:0]             i_s_axil_awprot,
  input  logic                   i_s_axil_awvalid,
  output logic                   o_s_axil_awready,
  input  logic [AXIL_DATA_W-1:0] i_s_axil_wdata,
  input  logic [3:0]             i_s_axil_wstrb,
  input  logic                   i_s_axil_wvalid,
  output logic                   o_s_axil_wready,
  output logic [1:0]             o_s_axil_bresp,
  output logic                   o_s_axil_bvalid,
  input  logic                   i_s_axil_bready,
  input  logic [AXIL_ADDR_W-1:0] i_s_axil_araddr,
  input  logic [2:0]             i_s_axil_arprot,
  input  logic                   i_s_axil_arvalid,
  output logic                   o_s_axil_arready,
  output logic [AXIL_DATA_W-1:0] o_s_axil_rdata,
  output logic [1:0]             o_s_axil_rresp,
  output logic                   o_s_axil_rvalid,
  input  logic                   i_s_axil_rready,

  // Memory write master
  output logic [AXI_ID_W-1:0]    o_m_axi_awid,
  output logic [AXI_ADDR_W-1:0]  o_m_axi_awaddr,
  output logic [7:0]             o_m_axi_awlen,
  output logic [2:0]             o_m_axi_awsize,
  output logic [1:0]             o_m_axi_awburst,
  output logic                   o_m_axi_awlock,
  output logic [3:0]             o_m_axi_awcache,
  output logic [2:0]             o_m_axi_awprot,
  output logic                   o_m_axi_awvalid,
  input  logic                   i_m_axi_awready,
  output logic [AXI_DATA_W-1:0]  o_m_axi_wdata,
  output logic [AXI_DATA_W/8-1:0] o_m_axi_wstrb,
  output logic                   o_m_axi_wlast,
  output logic                   o_m_axi_wvalid,
  input  logic                   i_m_axi_wready,
  input  logic [AXI_ID_W-1:0]    i_m_axi_bid,
  input  logic [1:0]             i_m_axi_bresp,
  input  logic                   i_m_axi_bvalid,
  output logic                   o_m_axi_bready,

  // Record tap and interrupt
  output logic                   o_rec_valid,
  output logic [REC_W-1:0]       o_rec_data,
  output logic                   o_irq
);

  // ==========================================================================
  // Build checks
  // ==========================================================================
  localparam int W_WORDS    = w_words(DET_BANDS);
  localparam int W_AW       = $clog2(W_WORDS);
  localparam int TP_AW      = $clog2(DET_BANDS * PIXELS / 4);
  localparam int RING_ENTRIES = WINDOW_BLOCKS + 2;
  localparam int RING_AW    = $clog2(ring_words(DET_BANDS));
  localparam int ENTRY_AW   = addr_bits(entry_words(DET_BANDS, SEGMENTS));
  localparam int SLOTS      = slots_per_line(PIXELS, LANES);
  localparam int RUNS_PER_LINE = runs_per_line(PIXELS, DET_BANDS, LANES);
  localparam int COUNT_W    = $clog2(MAX_BLOCK_LINES * MAX_PIXELS + 1);
  localparam int WIN_W      = STAT_W + 4;
  localparam int N_EVT_ING  = ino_ingest_pkg::ingest_evt_count(PIXELS);
  localparam int N_EVT_SEG  = 4 * (SEGMENTS - 1);
  localparam int N_EVT      = N_EVT_ING + 2 + 4 + RING_ENTRIES + 2 + 1 + N_EVT_SEG;

  initial begin
    if (PIXELS < 16 || PIXELS > MAX_PIXELS || PIXELS % 4 != 0)
      $fatal(1, "PIXELS out of range");
    if (DET_BANDS < 8 || DET_BANDS > MAX_DET_BANDS || DET_BANDS % 4 != 0)
      $fatal(1, "DET_BANDS out of range");
    if (IN_BANDS < DET_BANDS || IN_BANDS < 8 || IN_BANDS > MAX_IN_BANDS)
      $fatal(1, "IN_BANDS out of range");
    if (LANES < 1 || LANES > MAX_LANES)
      $fatal(1, "LANES out of range");
    if (BLOCK_LINES < 2 || BLOCK_LINES > MAX_BLOCK_LINES)
      $fatal(1, "BLOCK_LINES out of range");
    if (WINDOW_BLOCKS < 2 || WINDOW_BLOCKS > MAX_WINDOW_BLOCKS)
      $fatal(1, "WINDOW_BLOCKS out of range");
  end

  // Segment checks stop the elaboration in every tool
  if (SEGMENTS < 1 || SEGMENTS > MAX_SEGMENTS) begin : g_segments_range
    $error("SEGMENTS %0d out of range", SEGMENTS);
  end
  if (SEGMENTS > SLOTS) begin : g_segments_slots
    $error("SEGMENTS %0d exceeds the %0d pixel slots", SEGMENTS, SLOTS);
  end
  if (SEGMENTS > BLOCK_LINES * RUNS_PER_LINE) begin : g_segments_runs
    $error("SEGMENTS %0d exceeds the %0d run slots of a block", SEGMENTS,
           BLOCK_LINES * RUNS_PER_LINE);
  end

  // ==========================================================================
  // Interconnect
  // ==========================================================================
  // Configuration and commands
  logic                   cfg_enable;
  logic                   cfg_host_mode;
  logic                   cfg_segmented;
  logic [SEGMENT_W-1:0]   cfg_upload_seg;
  logic [SAMPLE_W-1:0]    cfg_sat_level;
  logic [D_W-1:0]         cfg_flag_thr;
  logic [D_W-1:0]         cfg_excl_thr;
  logic [SHIFT_W-1:0]     cfg_load_shift;
  logic [31:0]            cfg_min_count;
  logic [31:0]            cfg_ring_base;
  logic [31:0]            cfg_ring_size;
  logic [31:0]            cfg_ring_tail;
  logic                   cmd_stats_restart;
  logic                   cmd_bandmap_commit;
  logic                   cmd_mask_commit;
  logic                   cmd_upload_done;
  logic                   cmd_writer_clear;
  logic                   cmd_log_clear;
  logic                   stats_restart;

  // Host windows
  host_req_t              bandmap_req;
  host_rsp_t              bandmap_rsp;
  host_req_t              mask_req;
  host_rsp_t              mask_rsp;
  host_req_t              coef_req;
  host_rsp_t              coef_rsp;
  host_req_t              diag_req;
  host_rsp_t              diag_rsp;
  host_req_t              log_req;
  host_rsp_t              log_rsp;

  // Ingest
  logic                   ingest_ready;
  logic                   bandmap_busy;
  logic                   mask_busy;
  logic                   bandmap_refused;
  logic                   bandmap_refuse;
  logic                   table_err;
  logic                   gap_ok;
  logic                   tp_wr;
  logic                   tp_wr_bank;
  logic [TP_AW-1:0]       tp_wr_addr;
  logic [TP_W-1:0]        tp_wr_data;
  logic                   line_acc;
  logic                   line_bank;
  line_ctx_t              line_ctx;
  logic                   drop_short;
  logic                   drop_long;
  logic                   drop_overrun;
  logic                   drop_table;

  // Sequencer
  sched_t                 sched;
  seg_sched_t             seg;
  seq_ctx_t               seq_ctx;
  logic [31:0]            line_period;
  logic [31:0]            busy_cycles;
  logic                   line_done;

  // Feed
  logic                   mu_rd;
  logic [5:0]             mu_addr;
  logic [MU_W-1:0]        mu_rdata;
  logic                   mu_ok;
  logic                   feed_valid;
  logic [5:0]             feed_band;
  logic                   feed_first;
  logic                   feed_last;
  logic [LANES-1:0][X_W-1:0] feed_x;
  logic [MU_W-1:0]        feed_mu;
  logic                   feed_mu_ok;
  pix_status_t [LANES-1:0] feed_stat;
  logic [LANES-1:0]       feed_pix;

  // Score
  logic                   w_rd;
  logic [W_AW-1:0]        w_addr;
  logic [W_WORD_W-1:0]    w_rdata;
  logic                   w_ok;
  logic [WE_W-1:0]        w_exp;
  logic [LANES-1:0]       lane_d_valid;
  logic [LANES-1:0][D_W-1:0] lane_d;
  pix_status_t [LANES-1:0] lane_stat;
  logic [LANES-1:0]       lane_no_stats;
  logic [LANES-1:0]       lane_pix;
  logic [LANES-1:0][DET_BANDS-1:0][X_W-1:0] lane_x;

  // Coefficient bank status
  logic                   active_valid;
  logic                   active_host;
  logic                   active_stale;
  logic [7:0]             active_window;
  logic                   active_bank;
  logic                   bank_pending;
  logic                   upload_open;
  logic [MAX_SEGMENTS-1:0] seg_valid;
  logic [MAX_SEGMENTS-1:0] seg_host;
  logic [MAX_SEGMENTS-1:0] seg_stale;
  logic [MAX_SEGMENTS-1:0] seg_pending;
  logic [MAX_SEGMENTS-1:0] seg_bank;
  logic [MAX_SEGMENTS-1:0][7:0] seg_window;

  // Record former
  logic [LANES-1:0]       incl_valid;
  logic [LANES-1:0]       incl;
  logic                   rec_valid;
  logic [REC_W-1:0]       rec_data;
  logic                   sum_taken;

  // Event writer
  logic [31:0]            ring_head;
  logic                   rec_drop_full;
  logic                   rec_drop_uncorr;
  logic                   rec_written;
  logic [7:0]             dropped_since;
  logic                   writer_err;
  logic                   writer_wait;

  // Statistics
  logic                   scat_rd;
  logic                   scat_rd_sel;
  logic [ENTRY_AW-1:0]    scat_rd_addr;
  logic [SEGMENT_W-1:0]   scat_rd_seg;
  logic [RING_WORD_W-1:0] scat_rdata;
  logic                   scat_wr;
  logic                   scat_wr_sel;
  logic [ENTRY_AW-1:0]    scat_wr_addr;
  logic [RING_WORD_W-1:0] scat_wr_data;
  logic                   block_done;
  logic                   block_sel;
  logic [MAX_SEGMENTS-1:0][COUNT_W-1:0] block_count;
  logic [MAX_SEGMENTS-1:0][3:0] seg_live;
  logic                   win_valid;
  logic [STAT_LANES-1:0][WIN_W-1:0] win_data;
  logic                   win_err;
  logic [31:0]            win_count;
  logic [MAX_WINDOW_BLOCKS-1:0] win_mask;
  logic [3:0]             win_blocks;

  // Factorization engine
  logic                   win_start;
  logic                   win_rd;
  logic [RING_AW-1:0]     win_addr;
  logic                   fact_wr;
  logic [W_AW-1:0]        fact_w_addr;
  logic [W_WORD_W-1:0]    fact_w_data;
  logic                   fact_mu_wr;
  logic [5:0]             fact_mu_addr;
  logic [MU_W-1:0]        fact_mu_data;
  logic                   fact_done;
  logic [WE_W-1:0]        fact_exp;
  logic [MAX_WINDOW_BLOCKS-1:0] fact_window;
  logic                   fact_fail;
  logic                   fact_restart;
  logic                   fact_seg_restart;
  logic [SEGMENT_W-1:0]   fact_seg;
  logic                   fact_running;
  ino_factor_pkg::fact_outcome_e fact_outcome;
  logic [ino_factor_pkg::CAUSE_W-1:0] fact_cause;

  // Error events and log
  edac_evt_t [N_EVT_ING-1:0]    evt_ingest;
  edac_evt_t [1:0]              evt_transp;
  edac_evt_t [4*SEGMENTS-1:0]   evt_coef;
  edac_evt_t [RING_ENTRIES-1:0] evt_ring;
  edac_evt_t [1:0]              evt_fifo;
  edac_evt_t                    evt_work;
  edac_evt_t [N_EVT-1:0]        evt_all;
  logic                   err_uncorr;
  logic                   err_corr;
  logic [11:0]            line_flags;

  // The bank RAMs of segments above 0 come after every other source, so the
  // sources of the global mode keep their places in the log's order
  if (SEGMENTS > 1) begin : g_evt_seg
    assign evt_all = {evt_coef[4*SEGMENTS-1:4], evt_work, evt_fifo, evt_ring, evt_coef[3:0],
                      evt_transp, evt_ingest};
  end else begin : g_evt_one
    assign evt_all = {evt_work, evt_fifo, evt_ring, evt_coef, evt_transp, evt_ingest};
  end

  // ==========================================================================
  // Ingest
  // ==========================================================================
  // A low window count restarts the statistics like the host command
  assign stats_restart = cmd_stats_restart | fact_restart;

  ino_ingest #(
    .PIXELS   (PIXELS),
    .IN_BANDS (IN_BANDS),
    .DET_BANDS(DET_BANDS)
  ) u_ingest (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_s_axis_tdata   (i_s_axis_tdata),
    .i_s_axis_tvalid  (i_s_axis_tvalid),
    .o_s_axis_tready  (o_s_axis_tready),
    .i_s_axis_tlast   (i_s_axis_tlast),
    .i_s_axis_tuser   (i_s_axis_tuser[0]),
    .i_time_tag       (i_time_tag),
    .i_enable         (cfg_enable),
    .i_segmented      (cfg_segmented),
    .i_sat_level      (cfg_sat_level),
    .i_flag_thr       (cfg_flag_thr),
    .i_excl_thr       (cfg_excl_thr),
    .i_stats_restart  (stats_restart),
    .i_bandmap_commit (cmd_bandmap_commit),
    .i_mask_commit    (cmd_mask_commit),
    .i_bandmap_host   (bandmap_req),
    .o_bandmap_rsp    (bandmap_rsp),
    .i_mask_host      (mask_req),
    .o_mask_rsp       (mask_rsp),
    .o_ready          (ingest_ready),
    .o_bandmap_busy   (bandmap_busy),
    .o_mask_busy      (mask_busy),
    .o_bandmap_refused(bandmap_refused),
    .o_bandmap_refuse (bandmap_refuse),
    .o_table_err      (table_err),
    .i_gap_ok         (gap_ok),
    .o_tp_wr          (tp_wr),
    .o_tp_wr_bank     (tp_wr_bank),
    .o_tp_wr_addr     (tp_wr_addr),
    .o_tp_wr_data     (tp_wr_data),
    .o_line_acc       (line_acc),
    .o_line_bank      (line_bank),
    .o_line_ctx       (line_ctx),
    .o_drop_short     (drop_short),
    .o_drop_long      (drop_long),
    .o_drop_overrun   (drop_overrun),
    .o_drop_table     (drop_table),
    .o_evt            (evt_ingest)
  );

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  ino_sequencer #(
    .PIXELS       (PIXELS),
    .DET_BANDS    (DET_BANDS),
    .LANES        (LANES),
    .BLOCK_LINES  (BLOCK_LINES),
    .WINDOW_BLOCKS(WINDOW_BLOCKS),
    .SEGMENTS     (SEGMENTS)
  ) u_sequencer (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_line_acc   (line_acc),
    .i_line_ctx   (line_ctx),
    .i_seg_restart_req(fact_seg_restart),
    .i_seg_restart_seg(fact_seg),
    .o_gap_ok     (gap_ok),
    .o_sched      (sched),
    .o_seg        (seg),
    .o_ctx        (seq_ctx),
    .o_line_period(line_period),
    .o_busy_cycles(busy_cycles),
    .o_line_done  (line_done)
  );

  // ==========================================================================
  // Transposer
  // ==========================================================================
  ino_transposer #(
    .PIXELS   (PIXELS),
    .DET_BANDS(DET_BANDS),
    .LANES    (LANES)
  ) u_transposer (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_tp_wr      (tp_wr),
    .i_tp_wr_bank (tp_wr_bank),
    .i_tp_wr_addr (tp_wr_addr),
    .i_tp_wr_data (tp_wr_data),
    .i_line_acc   (line_acc),
    .i_line_bank  (line_bank),
    .i_sched      (sched),
    .o_mu_rd      (mu_rd),
    .o_mu_addr    (mu_addr),
    .i_mu_rdata   (mu_rdata),
    .i_mu_ok      (mu_ok),
    .o_feed_valid (feed_valid),
    .o_feed_band  (feed_band),
    .o_feed_first (feed_first),
    .o_feed_last  (feed_last),
    .o_feed_x     (feed_x),
    .o_feed_mu    (feed_mu),
    .o_feed_mu_ok (feed_mu_ok),
    .o_feed_stat  (feed_stat),
    .o_feed_pix   (feed_pix),
    .o_evt        (evt_transp)
  );

  // ==========================================================================
  // Coefficient banks
  // ==========================================================================
  ino_coef_bank #(
    .DET_BANDS(DET_BANDS),
    .SEGMENTS (SEGMENTS)
  ) u_coef (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_sched         (sched),
    .i_seg           (seg),
    .i_ctx           (seq_ctx),
    .i_w_rd          (w_rd),
    .i_w_addr        (w_addr),
    .o_w_rdata       (w_rdata),
    .o_w_ok          (w_ok),
    .o_w_exp         (w_exp),
    .i_mu_rd         (mu_rd),
    .i_mu_addr       (mu_addr),
    .o_mu_rdata      (mu_rdata),
    .o_mu_ok         (mu_ok),
    .o_vm_rdata      (),
    .i_const_rd      (1'b0),
    .i_const_target  ('0),
    .o_const_ok      (),
    .o_const_rdata   (),
    .o_target_mask   (),
    .o_ev            (),
    .o_gen           (),
    .i_host_mode     (cfg_host_mode),
    .i_segmented_cfg (cfg_segmented),
    .i_upload_seg    (cfg_upload_seg),
    .i_upload_done   (cmd_upload_done),
    .i_host          (coef_req),
    .o_host          (coef_rsp),
    .i_fact_wr       (fact_wr),
    .i_fact_w_addr   (fact_w_addr),
    .i_fact_w_data   (fact_w_data),
    .i_fact_mu_wr    (fact_mu_wr),
    .i_fact_mu_addr  (fact_mu_addr),
    .i_fact_mu_data  (fact_mu_data),
    .i_fact_done     (fact_done),
    .i_fact_exp      (fact_exp),
    .i_fact_window   (fact_window),
    .i_fact_fail     (fact_fail),
    .i_fact_seg      (fact_seg),
    .i_fact_vm_data     ('0),
    .i_fact_const_wr    (1'b0),
    .i_fact_const_target('0),
    .i_fact_const_data  ('0),
    .i_fact_mask        ('0),
    .i_fact_ev          ('0),
    .i_fact_gen         ('0),
    .o_active_valid  (active_valid),
    .o_active_host   (active_host),
    .o_active_stale  (active_stale),
    .o_active_window (active_window),
    .o_active_bank   (active_bank),
    .o_pending       (bank_pending),
    .o_upload_open   (upload_open),
    .o_seg_valid     (seg_valid),
    .o_seg_host      (seg_host),
    .o_seg_stale     (seg_stale),
    .o_seg_pending   (seg_pending),
    .o_seg_bank      (seg_bank),
    .o_seg_window    (seg_window),
    .o_evt           (evt_coef)
  );

  // ==========================================================================
  // Score engine
  // ==========================================================================
  ino_score_engine #(
    .PIXELS   (PIXELS),
    .DET_BANDS(DET_BANDS),
    .LANES    (LANES)
  ) u_score (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_sched        (sched),
    .i_seg          (seg),
    .o_w_rd         (w_rd),
    .o_w_addr       (w_addr),
    .i_w_rdata      (w_rdata),
    .i_w_ok         (w_ok),
    .i_w_exp        (w_exp),
    .o_const_rd     (),
    .o_const_addr   (),
    .i_const_rdata  ('0),
    .i_const_ok     (1'b0),
    .i_mf_mask      ('0),
    .i_mf_ev        ('0),
    .i_feed_valid   (feed_valid),
    .i_feed_band    (feed_band),
    .i_feed_first   (feed_first),
    .i_feed_last    (feed_last),
    .i_feed_x       (feed_x),
    .i_feed_mu      (feed_mu),
    .i_feed_mu_ok   (feed_mu_ok),
    .i_feed_stat    (feed_stat),
    .i_feed_pix     (feed_pix),
    .o_lane_d_valid (lane_d_valid),
    .o_lane_d       (lane_d),
    .o_lane_stat    (lane_stat),
    .o_lane_no_stats(lane_no_stats),
    .o_lane_pix     (lane_pix),
    .o_lane_x       (lane_x),
    .o_lane_mf_f    (),
    .o_lane_mf_mask (),
    .o_lane_mf_ev   ()
  );

  // ==========================================================================
  // Record former
  // ==========================================================================
  ino_record_former #(
    .PIXELS   (PIXELS),
    .DET_BANDS(DET_BANDS),
    .LANES    (LANES),
    .SEGMENTS (SEGMENTS)
  ) u_record (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_sched            (sched),
    .i_seg              (seg),
    .i_ctx              (seq_ctx),
    .i_lane_d_valid     (lane_d_valid),
    .i_lane_d           (lane_d),
    .i_lane_stat        (lane_stat),
    .i_lane_no_stats    (lane_no_stats),
    .i_lane_pix         (lane_pix),
    .i_lane_mf          ('0),
    .i_lane_target_valid('0),
    .i_lane_ev          ('0),
    .i_mf_line          ('0),
    .i_seg_valid        (seg_valid),
    .i_seg_host         (seg_host),
    .i_seg_stale        (seg_stale),
    .i_seg_window       (seg_window),
    .i_rec_dropped      (dropped_since),
    .o_sum_taken        (sum_taken),
    .o_incl_valid       (incl_valid),
    .o_incl             (incl),
    .o_rec_valid        (rec_valid),
    .o_rec_data         (rec_data),
    .o_line_flags       (line_flags)
  );

  assign o_rec_valid = rec_valid;
  assign o_rec_data  = rec_data;

  // ==========================================================================
  // Statistics: scatter accumulator and ring
  // ==========================================================================
  ino_scatter_accum #(
    .PIXELS       (PIXELS),
    .DET_BANDS    (DET_BANDS),
    .LANES        (LANES),
    .BLOCK_LINES  (BLOCK_LINES),
    .WINDOW_BLOCKS(WINDOW_BLOCKS),
    .SEGMENTS     (SEGMENTS)
  ) u_scatter (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_sched       (sched),
    .i_seg         (seg),
    .i_ctx         (seq_ctx),
    .i_lane_d_valid(lane_d_valid),
    .i_lane_pix    (lane_pix),
    .i_lane_x      (lane_x),
    .i_incl_valid  (incl_valid),
    .i_incl        (incl),
    .o_scat_rd     (scat_rd),
    .o_scat_rd_sel (scat_rd_sel),
    .o_scat_rd_addr(scat_rd_addr),
    .o_scat_rd_seg (scat_rd_seg),
    .i_scat_rdata  (scat_rdata),
    .o_scat_wr     (scat_wr),
    .o_scat_wr_sel (scat_wr_sel),
    .o_scat_wr_addr(scat_wr_addr),
    .o_scat_wr_data(scat_wr_data),
    .o_block_done  (block_done),
    .o_block_sel   (block_sel),
    .o_block_count (block_count)
  );

  ino_stat_ring #(
    .DET_BANDS    (DET_BANDS),
    .WINDOW_BLOCKS(WINDOW_BLOCKS),
    .BLOCK_LINES  (BLOCK_LINES),
    .SEGMENTS     (SEGMENTS)
  ) u_ring (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_sched       (sched),
    .i_seg         (seg),
    .i_ctx         (seq_ctx),
    .i_scat_rd     (scat_rd),
    .i_scat_rd_sel (scat_rd_sel),
    .i_scat_rd_addr(scat_rd_addr),
    .i_scat_rd_seg (scat_rd_seg),
    .o_scat_rdata  (scat_rdata),
    .i_scat_wr     (scat_wr),
    .i_scat_wr_sel (scat_wr_sel),
    .i_scat_wr_addr(scat_wr_addr),
    .i_scat_wr_data(scat_wr_data),
    .i_block_done  (block_done),
    .i_block_sel   (block_sel),
    .i_block_count (block_count),
    .i_win_start   (win_start),
    .i_win_seg     (fact_seg),
    .i_win_rd      (win_rd),
    .i_win_addr    (win_addr),
    .o_win_valid   (win_valid),
    .o_win_data    (win_data),
    .o_win_err     (win_err),
    .o_win_count   (win_count),
    .o_win_mask    (win_mask),
    .o_win_blocks  (win_blocks),
    .o_seg_live    (seg_live),
    .i_host_req    (diag_req),
    .o_host_rsp    (diag_rsp),
    .o_evt         (evt_ring)
  );

  // ==========================================================================
  // Factorization engine
  // ==========================================================================
  ino_factor_engine #(
    .DET_BANDS    (DET_BANDS),
    .WINDOW_BLOCKS(WINDOW_BLOCKS),
    .SEGMENTS     (SEGMENTS)
  ) u_factor (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_sched       (sched),
    .i_seg         (seg),
    .i_ctx         (seq_ctx),
    .i_load_shift  (cfg_load_shift),
    .i_min_count   (cfg_min_count),
    .i_host_mode   (cfg_host_mode),
    .i_seg_pending (seg_pending),
    .i_upload_open (upload_open),
    .o_win_start   (win_start),
    .o_win_rd      (win_rd),
    .o_win_addr    (win_addr),
    .i_win_valid   (win_valid),
    .i_win_data    (win_data),
    .i_win_err     (win_err),
    .i_win_count   (win_count),
    .i_win_mask    (win_mask),
    .o_fact_wr     (fact_wr),
    .o_fact_w_addr (fact_w_addr),
    .o_fact_w_data (fact_w_data),
    .o_fact_mu_wr  (fact_mu_wr),
    .o_fact_mu_addr(fact_mu_addr),
    .o_fact_mu_data(fact_mu_data),
    .o_fact_done   (fact_done),
    .o_fact_exp    (fact_exp),
    .o_fact_window (fact_window),
    .o_fact_fail   (fact_fail),
    .o_restart_req (fact_restart),
    .o_seg_restart_req(fact_seg_restart),
    .o_run_seg     (fact_seg),
    .o_running     (fact_running),
    .o_outcome     (fact_outcome),
    .o_fact_cause  (fact_cause),
    .o_evt         (evt_work)
  );

  // ==========================================================================
  // Event writer
  // ==========================================================================
  ino_event_writer #(
    .FIFO_WORDS(FIFO_WORDS)
  ) u_writer (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_rec_valid     (rec_valid),
    .i_rec_data      (rec_data),
    .i_ring_base     (cfg_ring_base),
    .i_ring_size     (cfg_ring_size),
    .i_ring_tail     (cfg_ring_tail),
    .o_ring_head     (ring_head),
    .i_clear_err     (cmd_writer_clear),
    .o_m_axi_awid    (o_m_axi_awid),
    .o_m_axi_awaddr  (o_m_axi_awaddr),
    .o_m_axi_awlen   (o_m_axi_awlen),
    .o_m_axi_awsize  (o_m_axi_awsize),
    .o_m_axi_awburst (o_m_axi_awburst),
    .o_m_axi_awlock  (o_m_axi_awlock),
    .o_m_axi_awcache (o_m_axi_awcache),
    .o_m_axi_awprot  (o_m_axi_awprot),
    .o_m_axi_awvalid (o_m_axi_awvalid),
    .i_m_axi_awready (i_m_axi_awready),
    .o_m_axi_wdata   (o_m_axi_wdata),
    .o_m_axi_wstrb   (o_m_axi_wstrb),
    .o_m_axi_wlast   (o_m_axi_wlast),
    .o_m_axi_wvalid  (o_m_axi_wvalid),
    .i_m_axi_wready  (i_m_axi_wready),
    .i_m_axi_bid     (i_m_axi_bid),
    .i_m_axi_bresp   (i_m_axi_bresp),
    .i_m_axi_bvalid  (i_m_axi_bvalid),
    .o_m_axi_bready  (o_m_axi_bready),
    .o_drop_full     (rec_drop_full),
    .o_drop_uncorr   (rec_drop_uncorr),
    .o_rec_written   (rec_written),
    .o_dropped_since (dropped_since),
    .i_sum_taken     (sum_taken),
    .o_err           (writer_err),
    .o_wait          (writer_wait),
    .o_evt           (evt_fifo)
  );

  // ==========================================================================
  // Error log
  // ==========================================================================
  ino_error_log #(
    .N_SRC(N_EVT)
  ) u_errlog (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_evt   (evt_all),
    .i_clear (cmd_log_clear),
    .i_host  (log_req),
    .o_host  (log_rsp),
    .o_uncorr(err_uncorr),
    .o_corr  (err_corr)
  );

  // ==========================================================================
  // Register file
  // ==========================================================================
  ino_regs #(
    .PIXELS       (PIXELS),
    .IN_BANDS     (IN_BANDS),
    .DET_BANDS    (DET_BANDS),
    .LANES        (LANES),
    .BLOCK_LINES  (BLOCK_LINES),
    .WINDOW_BLOCKS(WINDOW_BLOCKS),
    .SEGMENTS     (SEGMENTS)
  ) u_regs (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_s_axil_awaddr  (i_s_axil_awaddr),
    .i_s_axil_awprot  (i_s_axil_awprot),
    .i_s_axil_awvalid (i_s_axil_awvalid),
    .o_s_axil_awready (o_s_axil_awready),
    .i_s_axil_wdata   (i_s_axil_wdata),
    .i_s_axil_wstrb   (i_s_axil_wstrb),
    .i_s_axil_wvalid  (i_s_axil_wvalid),
    .o_s_axil_wready  (o_s_axil_wready),
    .o_s_axil_bresp   (o_s_axil_bresp),
    .o_s_axil_bvalid  (o_s_axil_bvalid),
    .i_s_axil_bready  (i_s_axil_bready),
    .i_s_axil_araddr  (i_s_axil_araddr),
    .i_s_axil_arprot  (i_s_axil_arprot),
    .i_s_axil_arvalid (i_s_axil_arvalid),
    .o_s_axil_arready (o_s_axil_arready),
    .o_s_axil_rdata   (o_s_axil_rdata),
    .o_s_axil_rresp   (o_s_axil_rresp),
    .o_s_axil_rvalid  (o_s_axil_rvalid),
    .i_s_axil_rready  (i_s_axil_rready),
    .o_enable         (cfg_enable),
    .o_host_mode      (cfg_host_mode),
    .o_segmented      (cfg_segmented),
    .o_upload_seg     (cfg_upload_seg),
    .o_sat_level      (cfg_sat_level),
    .o_flag_thr       (cfg_flag_thr),
    .o_excl_thr       (cfg_excl_thr),
    .o_load_shift     (cfg_load_shift),
    .o_min_count      (cfg_min_count),
    .o_ring_base      (cfg_ring_base),
    .o_ring_size      (cfg_ring_size),
    .o_ring_tail      (cfg_ring_tail),
    .o_stats_restart  (cmd_stats_restart),
    .o_bandmap_commit (cmd_bandmap_commit),
    .o_mask_commit    (cmd_mask_commit),
    .o_upload_done    (cmd_upload_done),
    .o_writer_clear   (cmd_writer_clear),
    .o_log_clear      (cmd_log_clear),
    .o_bandmap_req    (bandmap_req),
    .i_bandmap_rsp    (bandmap_rsp),
    .o_mask_req       (mask_req),
    .i_mask_rsp       (mask_rsp),
    .o_coef_req       (coef_req),
    .i_coef_rsp       (coef_rsp),
    .o_diag_req       (diag_req),
    .i_diag_rsp       (diag_rsp),
    .o_log_req        (log_req),
    .i_log_rsp        (log_rsp),
    .i_ready          (ingest_ready),
    .i_bandmap_busy   (bandmap_busy),
    .i_mask_busy      (mask_busy),
    .i_bandmap_refused(bandmap_refused),
    .i_bandmap_refuse (bandmap_refuse),
    .i_table_err      (table_err),
    .i_writer_err     (writer_err),
    .i_writer_wait    (writer_wait),
    .i_active_valid   (active_valid),
    .i_active_host    (active_host),
    .i_active_bank    (active_bank),
    .i_pending        (bank_pending),
    .i_stale          (active_stale),
    .i_upload_open    (upload_open),
    .i_seg_valid      (seg_valid),
    .i_seg_host       (seg_host),
    .i_seg_stale      (seg_stale),
    .i_seg_pending    (seg_pending),
    .i_seg_bank       (seg_bank),
    .i_seg_live       (seg_live),
    .i_seg_filled     (seg.filled),
    .i_fact_seg       (fact_seg),
    .i_mode           (seq_ctx.line.segmented),
    .i_line_acc       (line_acc),
    .i_drop_short     (drop_short),
    .i_drop_long      (drop_long),
    .i_drop_overrun   (drop_overrun),
    .i_drop_table     (drop_table),
    .i_rec_drop_full  (rec_drop_full),
    .i_rec_drop_uncorr(rec_drop_uncorr),
    .i_rec_written    (rec_written),
    .i_fact_start     (win_start),
    .i_fact_running   (fact_running),
    .i_line_done      (line_done),
    .i_log_uncorr     (err_uncorr),
    .i_line_period    (line_period),
    .i_busy_cycles    (busy_cycles),
    .i_ring_head      (ring_head),
    .i_fact_outcome   (fact_outcome),
    .i_fact_cause     (fact_cause),
    .i_line_first     (1'b0),
    .o_mf_ctx         (),
    .o_sig_commit     (),
    .o_sig_req        (),
    .i_sig_rsp        ('0),
    .i_sig_pending    (1'b0),
    .i_sig_gen        ('0),
    .i_sig_err        (1'b0),
    .i_seg_targets    ('0),
    .i_seg_gen        ('0),
    .i_tgt_disabled   ('0),
    .i_tgt_low_q      ('0),
    .i_tgt_range      ('0),
    .i_tgt_sig_uncorr ('0),
    .o_irq            (o_irq)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_rec_known: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown(o_rec_valid));
  a_tready_known: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown(o_s_axis_tready));
`endif

endmodule
