// ============================================================================
// tb_stats.sv : scatter and ring bench, global mode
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

  localparam int COUNT_W = $clog2(MAX_BLOCK_LINES * MAX_PIXELS + 1);

  // --------------------------------------------------------------------------
  // Scatter, global mode against the ring of one region
  // --------------------------------------------------------------------------
  logic                                 line_start;
  logic                                 scat_rd;
  logic                                 scat_rd_sel;
  logic [    ENTRY_AW-1:0]              scat_rd_addr;
  logic [   SEGMENT_W-1:0]              scat_rd_seg;
  logic [ RING_WORD_W-1:0]              scat_rdata;
  logic                                 scat_wr;
  logic                                 scat_wr_sel;
  logic [    ENTRY_AW-1:0]              scat_wr_addr;
  logic [ RING_WORD_W-1:0]              scat_wr_data;
  logic                                 block_done;
  logic                                 block_sel;
  logic [MAX_SEGMENTS-1:0][COUNT_W-1:0] block_count;

  tb_scatter #(
      .PIXELS       (PIXELS),
      .DET_BANDS    (DET_BANDS),
      .LANES        (LANES),
      .BLOCK_LINES  (BLOCK_LINES),
      .WINDOW_BLOCKS(WINDOW_BLOCKS),
      .SEGMENTS     (SEGMENTS),
      .PAIR_MODEL   (1'b0)
  ) u_scatter_bench (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_line_go     (i_line_go),
      .i_block_first (i_block_first),
      .i_block_last  (i_block_last),
      .i_segmented   (1'b0),
      .o_run         (o_run),
      .o_line_start  (line_start),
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

  // --------------------------------------------------------------------------
  // Ring
  // --------------------------------------------------------------------------
  tb_ring #(
      .DET_BANDS    (DET_BANDS),
      .WINDOW_BLOCKS(WINDOW_BLOCKS),
      .BLOCK_LINES  (BLOCK_LINES),
      .SEGMENTS     (SEGMENTS)
  ) u_ring_bench (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_line_start  (line_start),
      .i_block_num   (i_block_num),
      .i_block_first (i_block_first),
      .i_restart     (i_restart),
      .i_segmented   (1'b0),
      .i_seg_restart ('0),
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
      .o_seg_live    (),
      .i_host_req    (i_host_req),
      .i_host_we     (i_host_we),
      .i_host_addr   (i_host_addr),
      .i_host_wdata  (i_host_wdata),
      .o_host_ack    (o_host_ack),
      .o_host_err    (o_host_err),
      .o_host_rdata  (o_host_rdata),
      .o_evt_valid   (o_evt_valid),
      .o_evt_dbl     (o_evt_dbl),
      .o_evt_sweep   ()
  );

endmodule
