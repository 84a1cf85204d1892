// ============================================================================
// ino_regs.sv : AXI4-Lite register file and unit window arbitration
// ============================================================================

module ino_regs
  import ino_pkg::*;
  import ino_regs_pkg::*;
#(
    parameter  int PIXELS        = 1024,
    parameter  int IN_BANDS      = 256,
    parameter  int DET_BANDS     = 64,
    parameter  int LANES         = 4,
    parameter  int BLOCK_LINES   = 8,
    parameter  int WINDOW_BLOCKS = 8,
    parameter  int SEGMENTS      = 4,
    parameter  int TARGETS       = 0,
    localparam int STRB_W        = AXIL_DATA_W / 8,
    localparam int TW            = max2(TARGETS, 1),
    localparam int OUTCOME_W     = 4,
    localparam int CAUSE_W       = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite slave
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
    input  logic [            2:0] i_s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   i_s_axil_awvalid,
    output logic                   o_s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] i_s_axil_wdata,
    input  logic [     STRB_W-1:0] i_s_axil_wstrb,
    input  logic                   i_s_axil_wvalid,
    output logic                   o_s_axil_wready,
    output logic [            1:0] o_s_axil_bresp,
    output logic                   o_s_axil_bvalid,
    input  logic                   i_s_axil_bready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXIL_ADDR_W-1:0] i_s_axil_araddr,
    input  logic [            2:0] i_s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   i_s_axil_arvalid,
    output logic                   o_s_axil_arready,
    output logic [AXIL_DATA_W-1:0] o_s_axil_rdata,
    output logic [            1:0] o_s_axil_rresp,
    output logic                   o_s_axil_rvalid,
    input  logic                   i_s_axil_rready,

    // Configuration
    output logic                  o_enable,
    output logic                  o_host_mode,
    output logic                  o_segmented,
    output logic [ SEGMENT_W-1:0] o_upload_seg,
    output logic [  SAMPLE_W-1:0] o_sat_level,
    output logic [       D_W-1:0] o_flag_thr,
    output logic [       D_W-1:0] o_excl_thr,
    output logic [   SHIFT_W-1:0] o_load_shift,
    output logic [          31:0] o_min_count,
    output logic [AXI_ADDR_W-1:0] o_ring_base,
    output logic [          31:0] o_ring_size,
    output logic [          31:0] o_ring_tail,

    // Command pulses
    output logic o_stats_restart,
    output logic o_bandmap_commit,
    output logic o_mask_commit,
    output logic o_upload_done,
    output logic o_writer_clear,
    output logic o_log_clear,

    // Unit windows
    output host_req_t o_bandmap_req,
    input  host_rsp_t i_bandmap_rsp,
    output host_req_t o_mask_req,
    input  host_rsp_t i_mask_rsp,
    output host_req_t o_coef_req,
    input  host_rsp_t i_coef_rsp,
    output host_req_t o_diag_req,
    input  host_rsp_t i_diag_rsp,
    output host_req_t o_log_req,
    input  host_rsp_t i_log_rsp,

    // Status
    input logic i_ready,
    input logic i_bandmap_busy,
    input logic i_mask_busy,
    input logic i_bandmap_refused,
    input logic i_bandmap_refuse,
    input logic i_table_err,
    input logic i_writer_err,
    input logic i_writer_wait,
    input logic i_active_valid,
    input logic i_active_host,
    input logic i_active_bank,
    input logic i_pending,
    input logic i_stale,
    input logic i_upload_open,
    input logic i_fact_running,
    input logic i_mode,

    // Segment status
    input logic [MAX_SEGMENTS-1:0]      i_seg_valid,
    input logic [MAX_SEGMENTS-1:0]      i_seg_host,
    input logic [MAX_SEGMENTS-1:0]      i_seg_stale,
    input logic [MAX_SEGMENTS-1:0]      i_seg_pending,
    input logic [MAX_SEGMENTS-1:0]      i_seg_bank,
    input logic [MAX_SEGMENTS-1:0]      i_seg_filled,
    input logic [MAX_SEGMENTS-1:0][3:0] i_seg_live,

    // Event pulses
    input logic i_line_acc,
    input logic i_drop_short,
    input logic i_drop_long,
    input logic i_drop_overrun,
    input logic i_drop_table,
    input logic i_rec_drop_full,
    input logic i_rec_drop_uncorr,
    input logic i_rec_written,
    input logic i_fact_start,
    input logic i_line_done,
    input logic i_log_uncorr,

    // Performance and ring
    input logic [31:0] i_line_period,
    input logic [31:0] i_busy_cycles,
    input logic [31:0] i_ring_head,

    // Factorization run outcome, one cycle
    input logic [OUTCOME_W-1:0] i_fact_outcome,
    input logic [  CAUSE_W-1:0] i_fact_cause,
    input logic [SEGMENT_W-1:0] i_fact_seg,

    // Matched filter, unused and zero when TARGETS = 0
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                       i_line_first,
    /* verilator lint_on UNUSEDSIGNAL */
    output mf_ctx_t                                    o_mf_ctx,
    output logic                                       o_sig_commit,
    output host_req_t                                  o_sig_req,
    /* verilator lint_off UNUSEDSIGNAL */
    input  host_rsp_t                                  i_sig_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                       i_sig_pending,
    input  logic      [    MF_GEN_W-1:0]               i_sig_gen,
    input  logic                                       i_sig_err,
    input  logic      [MAX_SEGMENTS-1:0][      TW-1:0] i_seg_targets,
    input  logic      [MAX_SEGMENTS-1:0][MF_GEN_W-1:0] i_seg_gen,
    input  logic      [          TW-1:0]               i_tgt_disabled,
    input  logic      [          TW-1:0]               i_tgt_low_q,
    input  logic      [          TW-1:0]               i_tgt_range,
    input  logic      [          TW-1:0]               i_tgt_sig_uncorr,

    output logic o_irq
);

  // Window access timeout, cycles
  localparam int TIMEOUT = 64;
  localparam int UNITS = (TARGETS > 0) ? MAX_WINDOWS : WINDOWS;

  // ==========================================================================
  // Declarations
  // ==========================================================================
  logic                                      alive_r;

  logic                                      wr_window;
  logic      [      UNITS-1:0]               wr_select;
  logic      [AXIL_ADDR_W-1:0]               wr_offset;
  logic      [AXIL_DATA_W-1:0]               wr_data;
  logic                                      rd_window;
  logic      [      UNITS-1:0]               rd_select;
  logic      [AXIL_ADDR_W-1:0]               rd_offset;
  logic      [      IRQ_W-1:0]               irq_enable;
  logic      [      IRQ_W-1:0]               irq_clear;

  logic                                      win_start;
  logic                                      win_grant_rd;
  logic                                      win_grant_wr;
  logic                                      win_busy;
  logic                                      win_done;
  logic                                      win_err;
  logic      [AXIL_DATA_W-1:0]               win_rdata;
  host_req_t [      UNITS-1:0]               win_req;
  host_rsp_t [      UNITS-1:0]               win_rsp;

  logic      [   DETECT_W-1:0]               detect;
  logic      [         TW-1:0][MF_THR_W-1:0] mf_thr;
  logic      [         TW-1:0][MF_THR_W-1:0] mf_excl_thr;

  // ==========================================================================
  // Write channel, configuration and commands
  // ==========================================================================
  ino_regs_config #(
      .PIXELS   (PIXELS),
      .DET_BANDS(DET_BANDS),
      .SEGMENTS (SEGMENTS),
      .TARGETS  (TARGETS)
  ) u_config (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_alive         (alive_r),
      .i_s_axil_awaddr (i_s_axil_awaddr),
      .i_s_axil_awvalid(i_s_axil_awvalid),
      .o_s_axil_awready(o_s_axil_awready),
      .i_s_axil_wdata  (i_s_axil_wdata),
      .i_s_axil_wstrb  (i_s_axil_wstrb),
      .i_s_axil_wvalid (i_s_axil_wvalid),
      .o_s_axil_wready (o_s_axil_wready),
      .o_s_axil_bresp  (o_s_axil_bresp),
      .o_s_axil_bvalid (o_s_axil_bvalid),
      .i_s_axil_bready (i_s_axil_bready),
      .o_win_want      (wr_window),
      .o_win_select    (wr_select),
      .o_win_addr      (wr_offset),
      .o_win_wdata     (wr_data),
      .i_win_grant     (win_grant_wr),
      .i_win_done      (win_done),
      .i_win_err       (win_err),
      .i_upload_open   (i_upload_open),
      .o_enable        (o_enable),
      .o_host_mode     (o_host_mode),
      .o_segmented     (o_segmented),
      .o_upload_seg    (o_upload_seg),
      .o_sat_level     (o_sat_level),
      .o_flag_thr      (o_flag_thr),
      .o_excl_thr      (o_excl_thr),
      .o_load_shift    (o_load_shift),
      .o_min_count     (o_min_count),
      .o_ring_base     (o_ring_base),
      .o_ring_size     (o_ring_size),
      .o_ring_tail     (o_ring_tail),
      .o_irq_enable    (irq_enable),
      .o_irq_clear     (irq_clear),
      .o_stats_restart (o_stats_restart),
      .o_bandmap_commit(o_bandmap_commit),
      .o_mask_commit   (o_mask_commit),
      .o_upload_done   (o_upload_done),
      .o_writer_clear  (o_writer_clear),
      .o_log_clear     (o_log_clear),
      .o_detect        (detect),
      .o_mf_thr        (mf_thr),
      .o_mf_excl_thr   (mf_excl_thr),
      .o_sig_commit    (o_sig_commit)
  );

  // ==========================================================================
  // Read channel, counters and interrupts
  // ==========================================================================
  ino_regs_status #(
      .PIXELS       (PIXELS),
      .IN_BANDS     (IN_BANDS),
      .DET_BANDS    (DET_BANDS),
      .LANES        (LANES),
      .BLOCK_LINES  (BLOCK_LINES),
      .WINDOW_BLOCKS(WINDOW_BLOCKS),
      .SEGMENTS     (SEGMENTS),
      .TARGETS      (TARGETS)
  ) u_status (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_alive          (alive_r),
      .i_s_axil_araddr  (i_s_axil_araddr),
      .i_s_axil_arvalid (i_s_axil_arvalid),
      .o_s_axil_arready (o_s_axil_arready),
      .o_s_axil_rdata   (o_s_axil_rdata),
      .o_s_axil_rresp   (o_s_axil_rresp),
      .o_s_axil_rvalid  (o_s_axil_rvalid),
      .i_s_axil_rready  (i_s_axil_rready),
      .o_win_want       (rd_window),
      .o_win_select     (rd_select),
      .o_win_addr       (rd_offset),
      .i_win_grant      (win_grant_rd),
      .i_win_done       (win_done),
      .i_win_err        (win_err),
      .i_win_rdata      (win_rdata),
      .i_enable         (o_enable),
      .i_host_mode      (o_host_mode),
      .i_segmented      (o_segmented),
      .i_upload_seg     (o_upload_seg),
      .i_sat_level      (o_sat_level),
      .i_flag_thr       (o_flag_thr),
      .i_excl_thr       (o_excl_thr),
      .i_load_shift     (o_load_shift),
      .i_min_count      (o_min_count),
      .i_ring_base      (o_ring_base),
      .i_ring_size      (o_ring_size),
      .i_ring_tail      (o_ring_tail),
      .i_irq_enable     (irq_enable),
      .i_irq_clear      (irq_clear),
      .i_ready          (i_ready),
      .i_bandmap_busy   (i_bandmap_busy),
      .i_mask_busy      (i_mask_busy),
      .i_bandmap_refused(i_bandmap_refused),
      .i_bandmap_refuse (i_bandmap_refuse),
      .i_table_err      (i_table_err),
      .i_writer_err     (i_writer_err),
      .i_writer_wait    (i_writer_wait),
      .i_active_valid   (i_active_valid),
      .i_active_host    (i_active_host),
      .i_active_bank    (i_active_bank),
      .i_pending        (i_pending),
      .i_stale          (i_stale),
      .i_upload_open    (i_upload_open),
      .i_fact_running   (i_fact_running),
      .i_mode           (i_mode),
      .i_seg_valid      (i_seg_valid),
      .i_seg_host       (i_seg_host),
      .i_seg_stale      (i_seg_stale),
      .i_seg_pending    (i_seg_pending),
      .i_seg_bank       (i_seg_bank),
      .i_seg_filled     (i_seg_filled),
      .i_seg_live       (i_seg_live),
      .i_line_acc       (i_line_acc),
      .i_drop_short     (i_drop_short),
      .i_drop_long      (i_drop_long),
      .i_drop_overrun   (i_drop_overrun),
      .i_drop_table     (i_drop_table),
      .i_rec_drop_full  (i_rec_drop_full),
      .i_rec_drop_uncorr(i_rec_drop_uncorr),
      .i_rec_written    (i_rec_written),
      .i_fact_start     (i_fact_start),
      .i_line_done      (i_line_done),
      .i_log_uncorr     (i_log_uncorr),
      .i_line_period    (i_line_period),
      .i_busy_cycles    (i_busy_cycles),
      .i_ring_head      (i_ring_head),
      .i_fact_outcome   (i_fact_outcome),
      .i_fact_cause     (i_fact_cause),
      .i_fact_seg       (i_fact_seg),
      .i_detect         (detect),
      .i_mf_thr         (mf_thr),
      .i_mf_excl_thr    (mf_excl_thr),
      .i_sig_pending    (i_sig_pending),
      .i_sig_gen        (i_sig_gen),
      .i_sig_err        (i_sig_err),
      .i_seg_targets    (i_seg_targets),
      .i_seg_gen        (i_seg_gen),
      .i_tgt_disabled   (i_tgt_disabled),
      .i_tgt_low_q      (i_tgt_low_q),
      .i_tgt_range      (i_tgt_range),
      .i_tgt_sig_uncorr (i_tgt_sig_uncorr),
      .o_irq            (o_irq)
  );

  // ==========================================================================
  // Unit windows
  // ==========================================================================
  // Reads take the engine first when both sides ask in the same cycle
  assign win_grant_rd = rd_window & ~win_busy;
  assign win_grant_wr = wr_window & ~win_busy & ~rd_window;
  assign win_start    = win_grant_rd | win_grant_wr;

  ino_regs_window #(
      .WINDOWS(UNITS),
      .TIMEOUT(TIMEOUT)
  ) u_window (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (win_start),
      .i_select(win_grant_rd ? rd_select : wr_select),
      .i_we    (win_grant_wr),
      .i_addr  (win_grant_rd ? rd_offset : wr_offset),
      .i_wdata (wr_data),
      .o_busy  (win_busy),
      .o_done  (win_done),
      .o_err   (win_err),
      .o_rdata (win_rdata),
      .o_req   (win_req),
      .i_rsp   (win_rsp)
  );

  assign o_bandmap_req        = win_req[WIN_BANDMAP];
  assign o_mask_req           = win_req[WIN_MASK];
  assign o_coef_req           = win_req[WIN_COEF];
  assign o_diag_req           = win_req[WIN_DIAG];
  assign o_log_req            = win_req[WIN_LOG];
  assign win_rsp[WIN_BANDMAP] = i_bandmap_rsp;
  assign win_rsp[WIN_MASK]    = i_mask_rsp;
  assign win_rsp[WIN_COEF]    = i_coef_rsp;
  assign win_rsp[WIN_DIAG]    = i_diag_rsp;
  assign win_rsp[WIN_LOG]     = i_log_rsp;

  // ==========================================================================
  // Matched-filter window and line context
  // ==========================================================================
  if (TARGETS > 0) begin : g_mf
    mf_ctx_t ctx_r;
    mf_ctx_t ctx_nxt;

    assign o_sig_req        = win_req[WIN_SIG];
    assign win_rsp[WIN_SIG] = i_sig_rsp;

    always_comb begin
      ctx_nxt        = '0;
      ctx_nxt.detect = detect_e'(detect);
      for (int k = 0; k < TARGETS; k++) begin
        ctx_nxt.thr[k]      = mf_thr[k];
        ctx_nxt.excl_thr[k] = mf_excl_thr[k];
      end
    end

    // Sampled with the first beat, as the ingest samples FLAG_THRESHOLD
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ctx_r        <= '0;
        ctx_r.detect <= DETECT_RX;
        for (int k = 0; k < TARGETS; k++) begin
          ctx_r.thr[k]      <= MF_THR_RESET;
          ctx_r.excl_thr[k] <= MF_THR_RESET;
        end
      end else if (i_line_first) begin
        ctx_r <= ctx_nxt;
      end
    end

    assign o_mf_ctx = ctx_r;
  end else begin : g_no_mf
    assign o_sig_req = '0;
    assign o_mf_ctx  = '0;
  end

  // ==========================================================================
  // Reset release
  // ==========================================================================
  ino_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_alive (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (1'b1),
      .o_q    (alive_r)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_one_window_side :
  assert property (!(u_status.rd_state_r == RD_WINDOW && u_config.wr_state_r == WR_WINDOW));
  a_window_done :
  assert property (win_done |-> u_status.rd_state_r == RD_WINDOW ||
                   u_config.wr_state_r == WR_WINDOW);
  a_mf_ctx_held :
  assert property (i_rst_n ##1 !$past(i_line_first) |-> $stable(o_mf_ctx));
`endif

endmodule
