// ============================================================================
// tb_stats.sv : scatter and ring unit testbench top
// ============================================================================

module tb_stats
  import ino_pkg::*;
#(
    parameter  int PIXELS        = 16,
    parameter  int DET_BANDS     = 8,
    parameter  int LANES         = 1,
    parameter  int BLOCK_LINES   = 2,
    parameter  int WINDOW_BLOCKS = 2,
    parameter  int SEGMENTS      = 4,
    localparam int RING_WORDS    = ring_words(DET_BANDS),
    localparam int ENTRY_AW      = addr_bits(entry_words(DET_BANDS, SEGMENTS)),
    localparam int RING_AW       = $clog2(RING_WORDS),
    localparam int ENTRIES       = WINDOW_BLOCKS + 2,
    localparam int WIN_W         = STAT_W + 4
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // schedule and line context
    input  logic                           i_line_go,
    input  logic [            BLOCK_W-1:0] i_block_num,
    input  logic                           i_block_first,
    input  logic                           i_block_last,
    input  logic                           i_restart,
    output logic                           o_run,
    // lanes
    input  logic [              LANES-1:0] i_lane_d_valid,
    input  logic [              LANES-1:0] i_lane_pix,
    input  logic [LANES*DET_BANDS*X_W-1:0] i_lane_x,
    input  logic [              LANES-1:0] i_incl_valid,
    input  logic [              LANES-1:0] i_incl,
    // window
    input  logic                           i_win_start,
    input  logic                           i_win_rd,
    input  logic [            RING_AW-1:0] i_win_addr,
    output logic                           o_win_valid,
    output logic [   STAT_LANES*WIN_W-1:0] o_win_data,
    output logic                           o_win_err,
    output logic [                   31:0] o_win_count,
    output logic [  MAX_WINDOW_BLOCKS-1:0] o_win_mask,
    output logic [                    3:0] o_win_blocks,
    // host
    input  logic                           i_host_req,
    input  logic                           i_host_we,
    input  logic [        AXIL_ADDR_W-1:0] i_host_addr,
    input  logic [        AXIL_DATA_W-1:0] i_host_wdata,
    output logic                           o_host_ack,
    output logic                           o_host_err,
    output logic [        AXIL_DATA_W-1:0] o_host_rdata,
    // events
    output logic [            ENTRIES-1:0] o_evt_valid,
    output logic [            ENTRIES-1:0] o_evt_dbl
);

  localparam int SC = slot_cycles(DET_BANDS, LANES);
  localparam int SCHED_TOTAL = sched_cycles(PIXELS, DET_BANDS, LANES);
  localparam int COUNT_W = $clog2(MAX_BLOCK_LINES * MAX_PIXELS + 1);

  // --------------------------------------------------------------------------
  // Schedule counter
  // --------------------------------------------------------------------------
  sched_t                sched;
  seq_ctx_t              ctx;
  logic     [      31:0] sched_count_r;
  logic     [SLOT_W-1:0] slot_r;
  logic     [ CYC_W-1:0] cyc_r;
  logic                  run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r         <= 1'b0;
      sched_count_r <= '0;
      slot_r        <= '0;
      cyc_r         <= '0;
    end else if (i_line_go) begin
      run_r         <= 1'b1;
      sched_count_r <= '0;
      slot_r        <= '0;
      cyc_r         <= '0;
    end else if (run_r) begin
      sched_count_r <= sched_count_r + 1;
      if (int'(sched_count_r) == SCHED_TOTAL - 1) begin
        run_r <= 1'b0;
      end
      if (int'(cyc_r) == SC - 1) begin
        cyc_r  <= '0;
        slot_r <= slot_r + 1'b1;
      end else begin
        cyc_r <= cyc_r + 1'b1;
      end
    end
  end

  always_comb begin
    sched            = '0;
    sched.run        = run_r;
    sched.line_start = run_r && sched_count_r == '0;
    sched.slot_start = run_r && cyc_r == '0;
    sched.slot       = slot_r;
    sched.cyc        = cyc_r;
    ctx              = '0;
    ctx.block_num    = i_block_num;
    ctx.block_first  = i_block_first;
    ctx.block_last   = i_block_last;
    ctx.line.restart = i_restart;
  end

  assign o_run = run_r;

  // --------------------------------------------------------------------------
  // Units under test
  // --------------------------------------------------------------------------
  seg_sched_t                                 seg;
  logic                                       scat_rd;
  logic                                       scat_rd_sel;
  logic       [    ENTRY_AW-1:0]              scat_rd_addr;
  logic       [   SEGMENT_W-1:0]              scat_rd_seg;
  logic       [ RING_WORD_W-1:0]              scat_rdata;
  logic                                       scat_wr;
  logic                                       scat_wr_sel;
  logic       [    ENTRY_AW-1:0]              scat_wr_addr;
  logic       [ RING_WORD_W-1:0]              scat_wr_data;
  logic                                       block_done;
  logic                                       block_sel;
  logic       [MAX_SEGMENTS-1:0][COUNT_W-1:0] block_count;
  host_req_t                                  host_req;
  host_rsp_t                                  host_rsp;
  edac_evt_t  [     ENTRIES-1:0]              evt;

  // Global mode against the ring of one region
  tb_seg_model #(
      .PIXELS     (PIXELS),
      .LANES      (LANES),
      .BLOCK_LINES(BLOCK_LINES),
      .SEGMENTS   (SEGMENTS)
  ) u_seg_model (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sched      (sched),
      .i_block_first(i_block_first),
      .i_segmented  (1'b0),
      .o_seg        (seg)
  );

  ino_scatter_accum #(
      .PIXELS       (PIXELS),
      .DET_BANDS    (DET_BANDS),
      .LANES        (LANES),
      .BLOCK_LINES  (BLOCK_LINES),
      .WINDOW_BLOCKS(WINDOW_BLOCKS),
      .SEGMENTS     (SEGMENTS)
  ) u_accum (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_sched       (sched),
      .i_ctx         (ctx),
      .i_seg         (seg),
      .i_lane_d_valid(i_lane_d_valid),
      .i_lane_pix    (i_lane_pix),
      .i_lane_x      (i_lane_x),
      .i_incl_valid  (i_incl_valid),
      .i_incl        (i_incl),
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

  logic       [MAX_SEGMENTS-1:0][        3:0] seg_live;

  always_comb begin
    host_req       = '0;
    host_req.req   = i_host_req;
    host_req.we    = i_host_we;
    host_req.addr  = i_host_addr;
    host_req.wdata = i_host_wdata;
  end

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
      .i_win_start   (i_win_start),
      .i_win_seg     ('0),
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

  assign o_host_ack   = host_rsp.ack;
  assign o_host_err   = host_rsp.err;
  assign o_host_rdata = host_rsp.rdata;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_evt
    assign o_evt_valid[e] = evt[e].valid;
    assign o_evt_dbl[e]   = evt[e].dbl;
  end

endmodule
