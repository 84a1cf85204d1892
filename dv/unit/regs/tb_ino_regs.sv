// ============================================================================
// tb_ino_regs.sv : register file with flattened windows and AXI4-Lite names
// ============================================================================

module tb_ino_regs
  import ino_pkg::*;
#(
    parameter int PIXELS = 20,
    parameter int IN_BANDS = 13,
    parameter int DET_BANDS = 12,
    parameter int LANES = 3,
    parameter int BLOCK_LINES = 3,
    parameter int WINDOW_BLOCKS = 3,
    parameter int SEGMENTS = 3,
    parameter int TARGETS = 0
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    input  logic                   s_axil_rready,
    output logic                   s_axil_awready,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    output logic                   bandmap_req,
    output logic                   bandmap_we,
    output logic [AXIL_ADDR_W-1:0] bandmap_addr,
    output logic [AXIL_DATA_W-1:0] bandmap_wdata,
    input  logic                   bandmap_ack,
    input  logic                   bandmap_err,
    input  logic [AXIL_DATA_W-1:0] bandmap_rdata,
    output logic                   mask_req,
    output logic                   mask_we,
    output logic [AXIL_ADDR_W-1:0] mask_addr,
    output logic [AXIL_DATA_W-1:0] mask_wdata,
    input  logic                   mask_ack,
    input  logic                   mask_err,
    input  logic [AXIL_DATA_W-1:0] mask_rdata,
    output logic                   coef_req,
    output logic                   coef_we,
    output logic [AXIL_ADDR_W-1:0] coef_addr,
    output logic [AXIL_DATA_W-1:0] coef_wdata,
    input  logic                   coef_ack,
    input  logic                   coef_err,
    input  logic [AXIL_DATA_W-1:0] coef_rdata,
    output logic                   diag_req,
    output logic                   diag_we,
    output logic [AXIL_ADDR_W-1:0] diag_addr,
    output logic [AXIL_DATA_W-1:0] diag_wdata,
    input  logic                   diag_ack,
    input  logic                   diag_err,
    input  logic [AXIL_DATA_W-1:0] diag_rdata,
    output logic                   log_req,
    output logic                   log_we,
    output logic [AXIL_ADDR_W-1:0] log_addr,
    output logic [AXIL_DATA_W-1:0] log_wdata,
    input  logic                   log_ack,
    input  logic                   log_err,
    input  logic [AXIL_DATA_W-1:0] log_rdata,
    input  logic                   ready,
    input  logic                   bandmap_busy,
    input  logic                   mask_busy,
    input  logic                   bandmap_refused,
    input  logic                   bandmap_refuse,
    input  logic                   table_err,
    input  logic                   writer_err,
    input  logic                   writer_wait,
    input  logic                   active_valid,
    input  logic                   active_host,
    input  logic                   active_bank,
    input  logic                   pending,
    input  logic                   stale,
    input  logic                   upload_open,
    input  logic                   fact_running,
    input  logic                   mode,
    input  logic [            7:0] seg_valid,
    input  logic [            7:0] seg_host,
    input  logic [            7:0] seg_stale,
    input  logic [            7:0] seg_pending,
    input  logic [            7:0] seg_bank,
    input  logic [            7:0] seg_filled,
    input  logic [           31:0] seg_live,
    input  logic                   line_acc,
    input  logic                   drop_short,
    input  logic                   drop_long,
    input  logic                   drop_overrun,
    input  logic                   drop_table,
    input  logic                   rec_drop_full,
    input  logic                   rec_drop_uncorr,
    input  logic                   rec_written,
    input  logic                   fact_start,
    input  logic [            3:0] fact_outcome,
    input  logic [            2:0] fact_cause,
    input  logic [            2:0] fact_seg,
    input  logic                   line_done,
    input  logic                   log_uncorr,
    input  logic [           31:0] line_period,
    input  logic [           31:0] busy_cycles,
    input  logic [           31:0] ring_head,
    output logic                   enable,
    output logic                   host_mode,
    output logic                   segmented,
    output logic [            2:0] upload_seg,
    output logic [           15:0] sat_level,
    output logic [           47:0] flag_thr,
    output logic [           47:0] excl_thr,
    output logic [            5:0] load_shift,
    output logic [           31:0] min_count,
    output logic [           31:0] ring_base,
    output logic [           31:0] ring_size,
    output logic [           31:0] ring_tail,
    output logic                   stats_restart,
    output logic                   bandmap_commit,
    output logic                   mask_commit,
    output logic                   upload_done,
    output logic                   writer_clear,
    output logic                   log_clear,
    output logic                   irq,
    input  logic                   line_first,
    output logic [            1:0] mf_detect,
    output logic [          255:0] mf_thr,
    output logic [          255:0] mf_excl_thr,
    output logic                   sig_commit,
    output logic                   sig_req,
    output logic                   sig_we,
    output logic [AXIL_ADDR_W-1:0] sig_addr,
    output logic [AXIL_DATA_W-1:0] sig_wdata,
    input  logic                   sig_ack,
    input  logic                   sig_err,
    input  logic [AXIL_DATA_W-1:0] sig_rdata,
    input  logic                   sig_pending,
    input  logic [            7:0] sig_gen,
    input  logic                   sig_table_err,
    input  logic [           63:0] seg_targets,
    input  logic [           63:0] seg_gen,
    input  logic [            7:0] tgt_disabled,
    input  logic [            7:0] tgt_low_q,
    input  logic [            7:0] tgt_range,
    input  logic [            7:0] tgt_sig_uncorr,
    input  logic                   checks_off
);

  localparam int TW = (TARGETS > 0) ? TARGETS : 1;

  host_req_t bandmap_host_req;
  host_rsp_t bandmap_host_rsp;
  host_req_t mask_host_req;
  host_rsp_t mask_host_rsp;
  host_req_t coef_host_req;
  host_rsp_t coef_host_rsp;
  host_req_t diag_host_req;
  host_rsp_t diag_host_rsp;
  host_req_t log_host_req;
  host_rsp_t log_host_rsp;
  host_req_t sig_host_req;
  host_rsp_t sig_host_rsp;
  mf_ctx_t   mf_ctx;
  logic [MAX_SEGMENTS-1:0][TW-1:0] seg_targets_used;

  for (genvar g = 0; g < MAX_SEGMENTS; g++) begin : g_seg
    assign seg_targets_used[g] = seg_targets[8*g+:TW];
  end

  ino_regs #(
      .PIXELS(PIXELS),
      .IN_BANDS(IN_BANDS),
      .DET_BANDS(DET_BANDS),
      .LANES(LANES),
      .BLOCK_LINES(BLOCK_LINES),
      .WINDOW_BLOCKS(WINDOW_BLOCKS),
      .SEGMENTS(SEGMENTS),
      .TARGETS(TARGETS)
  ) u_regs (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_s_axil_awaddr(s_axil_awaddr),
      .i_s_axil_awprot(s_axil_awprot),
      .i_s_axil_awvalid(s_axil_awvalid),
      .i_s_axil_wdata(s_axil_wdata),
      .i_s_axil_wstrb(s_axil_wstrb),
      .i_s_axil_wvalid(s_axil_wvalid),
      .i_s_axil_bready(s_axil_bready),
      .i_s_axil_araddr(s_axil_araddr),
      .i_s_axil_arprot(s_axil_arprot),
      .i_s_axil_arvalid(s_axil_arvalid),
      .i_s_axil_rready(s_axil_rready),
      .o_s_axil_awready(s_axil_awready),
      .o_s_axil_wready(s_axil_wready),
      .o_s_axil_bresp(s_axil_bresp),
      .o_s_axil_bvalid(s_axil_bvalid),
      .o_s_axil_arready(s_axil_arready),
      .o_s_axil_rdata(s_axil_rdata),
      .o_s_axil_rresp(s_axil_rresp),
      .o_s_axil_rvalid(s_axil_rvalid),
      .o_enable(enable),
      .o_host_mode(host_mode),
      .o_segmented(segmented),
      .o_upload_seg(upload_seg),
      .o_sat_level(sat_level),
      .o_flag_thr(flag_thr),
      .o_excl_thr(excl_thr),
      .o_load_shift(load_shift),
      .o_min_count(min_count),
      .o_ring_base(ring_base),
      .o_ring_size(ring_size),
      .o_ring_tail(ring_tail),
      .o_stats_restart(stats_restart),
      .o_bandmap_commit(bandmap_commit),
      .o_mask_commit(mask_commit),
      .o_upload_done(upload_done),
      .o_writer_clear(writer_clear),
      .o_log_clear(log_clear),
      .o_bandmap_req(bandmap_host_req),
      .i_bandmap_rsp(bandmap_host_rsp),
      .o_mask_req(mask_host_req),
      .i_mask_rsp(mask_host_rsp),
      .o_coef_req(coef_host_req),
      .i_coef_rsp(coef_host_rsp),
      .o_diag_req(diag_host_req),
      .i_diag_rsp(diag_host_rsp),
      .o_log_req(log_host_req),
      .i_log_rsp(log_host_rsp),
      .i_ready(ready),
      .i_bandmap_busy(bandmap_busy),
      .i_mask_busy(mask_busy),
      .i_bandmap_refused(bandmap_refused),
      .i_bandmap_refuse(bandmap_refuse),
      .i_table_err(table_err),
      .i_writer_err(writer_err),
      .i_writer_wait(writer_wait),
      .i_active_valid(active_valid),
      .i_active_host(active_host),
      .i_active_bank(active_bank),
      .i_pending(pending),
      .i_stale(stale),
      .i_upload_open(upload_open),
      .i_fact_running(fact_running),
      .i_mode(mode),
      .i_seg_valid(seg_valid),
      .i_seg_host(seg_host),
      .i_seg_stale(seg_stale),
      .i_seg_pending(seg_pending),
      .i_seg_bank(seg_bank),
      .i_seg_filled(seg_filled),
      .i_seg_live(seg_live),
      .i_line_acc(line_acc),
      .i_drop_short(drop_short),
      .i_drop_long(drop_long),
      .i_drop_overrun(drop_overrun),
      .i_drop_table(drop_table),
      .i_rec_drop_full(rec_drop_full),
      .i_rec_drop_uncorr(rec_drop_uncorr),
      .i_rec_written(rec_written),
      .i_fact_start(fact_start),
      .i_line_done(line_done),
      .i_log_uncorr(log_uncorr),
      .i_line_period(line_period),
      .i_busy_cycles(busy_cycles),
      .i_ring_head(ring_head),
      .i_fact_outcome(fact_outcome),
      .i_fact_cause(fact_cause),
      .i_fact_seg(fact_seg),
      .i_line_first(line_first),
      .o_mf_ctx(mf_ctx),
      .o_sig_commit(sig_commit),
      .o_sig_req(sig_host_req),
      .i_sig_rsp(sig_host_rsp),
      .i_sig_pending(sig_pending),
      .i_sig_gen(sig_gen),
      .i_sig_err(sig_table_err),
      .i_seg_targets(seg_targets_used),
      .i_seg_gen(seg_gen),
      .i_tgt_disabled(tgt_disabled[TW-1:0]),
      .i_tgt_low_q(tgt_low_q[TW-1:0]),
      .i_tgt_range(tgt_range[TW-1:0]),
      .i_tgt_sig_uncorr(tgt_sig_uncorr[TW-1:0]),
      .o_irq(irq)
  );

  assign mf_detect   = mf_ctx.detect;
  assign mf_thr      = mf_ctx.thr;
  assign mf_excl_thr = mf_ctx.excl_thr;
  assign sig_req   = sig_host_req.req;
  assign sig_we    = sig_host_req.we;
  assign sig_addr  = sig_host_req.addr;
  assign sig_wdata = sig_host_req.wdata;
  assign sig_host_rsp = '{ack: sig_ack, err: sig_err, rdata: sig_rdata};

  assign bandmap_req   = bandmap_host_req.req;
  assign bandmap_we    = bandmap_host_req.we;
  assign bandmap_addr  = bandmap_host_req.addr;
  assign bandmap_wdata = bandmap_host_req.wdata;
  assign bandmap_host_rsp = '{ack: bandmap_ack, err: bandmap_err, rdata: bandmap_rdata};
  assign mask_req   = mask_host_req.req;
  assign mask_we    = mask_host_req.we;
  assign mask_addr  = mask_host_req.addr;
  assign mask_wdata = mask_host_req.wdata;
  assign mask_host_rsp = '{ack: mask_ack, err: mask_err, rdata: mask_rdata};
  assign coef_req   = coef_host_req.req;
  assign coef_we    = coef_host_req.we;
  assign coef_addr  = coef_host_req.addr;
  assign coef_wdata = coef_host_req.wdata;
  assign coef_host_rsp = '{ack: coef_ack, err: coef_err, rdata: coef_rdata};
  assign diag_req   = diag_host_req.req;
  assign diag_we    = diag_host_req.we;
  assign diag_addr  = diag_host_req.addr;
  assign diag_wdata = diag_host_req.wdata;
  assign diag_host_rsp = '{ack: diag_ack, err: diag_err, rdata: diag_rdata};
  assign log_req   = log_host_req.req;
  assign log_we    = log_host_req.we;
  assign log_addr  = log_host_req.addr;
  assign log_wdata = log_host_req.wdata;
  assign log_host_rsp = '{ack: log_ack, err: log_err, rdata: log_rdata};

  // Design assertions
  // The upset control flips every copy of a register on purpose, so the
  // register file's own assertions are held off until the reset after it.
  always @(checks_off) begin
    if (checks_off === 1'b1) begin
      $assertkill(0, u_regs);
    end else begin
      $asserton(0, u_regs);
    end
  end

endmodule
