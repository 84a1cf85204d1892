// ============================================================================
// tb_ring.sv : statistics ring bench with a driven scatter
// ============================================================================

module tb_ring
  import ino_pkg::*;
#(
    parameter  int DET_BANDS     = 8,
    parameter  int WINDOW_BLOCKS = 2,
    parameter  int BLOCK_LINES   = 2,
    parameter  int SEGMENTS      = 4,
    localparam int RING_WORDS    = ring_words(DET_BANDS),
    localparam int RING_AW       = $clog2(RING_WORDS),
    localparam int ENTRY_AW      = addr_bits(entry_words(DET_BANDS, SEGMENTS)),
    localparam int ENTRIES       = WINDOW_BLOCKS + 2,
    localparam int WIN_W         = STAT_W + 4
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // line start and its context
    input  logic                                 i_line_start,
    input  logic [                  BLOCK_W-1:0] i_block_num,
    input  logic                                 i_block_first,
    input  logic                                 i_restart,
    input  logic                                 i_segmented,
    input  logic [             MAX_SEGMENTS-1:0] i_seg_restart,
    // scatter
    input  logic                                 i_scat_rd,
    input  logic                                 i_scat_rd_sel,
    input  logic [                 ENTRY_AW-1:0] i_scat_rd_addr,
    input  logic [                SEGMENT_W-1:0] i_scat_rd_seg,
    output logic [              RING_WORD_W-1:0] o_scat_rdata,
    input  logic                                 i_scat_wr,
    input  logic                                 i_scat_wr_sel,
    input  logic [                 ENTRY_AW-1:0] i_scat_wr_addr,
    input  logic [              RING_WORD_W-1:0] i_scat_wr_data,
    input  logic                                 i_block_done,
    input  logic                                 i_block_sel,
    input  logic [MAX_SEGMENTS*RING_COUNT_W-1:0] i_block_count,
    // window
    input  logic                                 i_win_start,
    input  logic [                SEGMENT_W-1:0] i_win_seg,
    input  logic                                 i_win_rd,
    input  logic [                  RING_AW-1:0] i_win_addr,
    output logic                                 o_win_valid,
    output logic [         STAT_LANES*WIN_W-1:0] o_win_data,
    output logic                                 o_win_err,
    output logic [                         31:0] o_win_count,
    output logic [        MAX_WINDOW_BLOCKS-1:0] o_win_mask,
    output logic [                          3:0] o_win_blocks,
    output logic [           MAX_SEGMENTS*4-1:0] o_seg_live,
    // host
    input  logic                                 i_host_req,
    input  logic                                 i_host_we,
    input  logic [              AXIL_ADDR_W-1:0] i_host_addr,
    input  logic [              AXIL_DATA_W-1:0] i_host_wdata,
    output logic                                 o_host_ack,
    output logic                                 o_host_err,
    output logic [              AXIL_DATA_W-1:0] o_host_rdata,
    // events
    output logic [                  ENTRIES-1:0] o_evt_valid,
    output logic [                  ENTRIES-1:0] o_evt_dbl,
    output logic [                  ENTRIES-1:0] o_evt_sweep
);

  // --------------------------------------------------------------------------
  // Schedule, line context and segment view
  // --------------------------------------------------------------------------
  sched_t     sched;
  seq_ctx_t   ctx;
  seg_sched_t seg;

  always_comb begin
    sched              = '0;
    sched.run          = 1'b1;
    sched.line_start   = i_line_start;
    ctx                = '0;
    ctx.block_num      = i_block_num;
    ctx.block_first    = i_block_first;
    ctx.line.restart   = i_restart;
    ctx.line.segmented = i_segmented;
    seg                = '0;
    seg.segmented      = i_segmented;
    seg.last_seg       = i_segmented ? SEGMENT_W'(SEGMENTS - 1) : '0;
    seg.seg_restart    = i_line_start ? i_seg_restart : '0;
  end

  // --------------------------------------------------------------------------
  // Unit under test
  // --------------------------------------------------------------------------
  host_req_t                                      host_req;
  host_rsp_t                                      host_rsp;
  edac_evt_t [     ENTRIES-1:0]                   evt;
  logic      [MAX_SEGMENTS-1:0][RING_COUNT_W-1:0] block_count;
  logic      [MAX_SEGMENTS-1:0][             3:0] seg_live;

  always_comb begin
    host_req       = '0;
    host_req.req   = i_host_req;
    host_req.we    = i_host_we;
    host_req.addr  = i_host_addr;
    host_req.wdata = i_host_wdata;
  end

  assign block_count = i_block_count;

  ino_stat_ring #(
      .DET_BANDS    (DET_BANDS),
      .WINDOW_BLOCKS(WINDOW_BLOCKS),
      .BLOCK_LINES  (BLOCK_LINES),
      .SEGMENTS     (SEGMENTS)
  ) u_ring (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_sched       (sched),
      .i_ctx         (ctx),
      .i_seg         (seg),
      .i_scat_rd     (i_scat_rd),
      .i_scat_rd_sel (i_scat_rd_sel),
      .i_scat_rd_addr(i_scat_rd_addr),
      .i_scat_rd_seg (i_scat_rd_seg),
      .o_scat_rdata  (o_scat_rdata),
      .i_scat_wr     (i_scat_wr),
      .i_scat_wr_sel (i_scat_wr_sel),
      .i_scat_wr_addr(i_scat_wr_addr),
      .i_scat_wr_data(i_scat_wr_data),
      .i_block_done  (i_block_done),
      .i_block_sel   (i_block_sel),
      .i_block_count (block_count),
      .i_win_start   (i_win_start),
      .i_win_seg     (i_win_seg),
      .i_win_rd      (i_win_rd),
      .i_win_addr    (i_win_addr),
      .o_win_valid   (o_win_valid),
      .o_win_data    (o_win_data),
      .o_win_err     (o_win_err),
      .o_win_count   (o_win_count),
      .o_win_mask    (o_win_mask),
      .o_win_blocks  (o_win_blocks),
      .o_seg_live    (seg_live),
      .i_host_req    (host_req),
      .o_host_rsp    (host_rsp),
      .o_evt         (evt)
  );

  assign o_seg_live   = seg_live;
  assign o_host_ack   = host_rsp.ack;
  assign o_host_err   = host_rsp.err;
  assign o_host_rdata = host_rsp.rdata;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_evt
    assign o_evt_valid[e] = evt[e].valid;
    assign o_evt_dbl[e]   = evt[e].dbl;
    assign o_evt_sweep[e] = evt[e].sweep;
  end

endmodule
