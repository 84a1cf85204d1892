// ============================================================================
// ring_formal.sv : proof harness, one access per ring entry RAM
// ============================================================================

module ring_formal
  import ino_pkg::*;
#(
    parameter  int PIXELS      = 16,
    parameter  int DET_BANDS   = 8,
    parameter  int LANES       = 4,
    parameter  int BLOCK_LINES = 2,
    parameter  int SEGMENTS    = 2,
    localparam int RING_AW     = $clog2(ring_words(DET_BANDS))
) (
    input logic                                              i_clk,
    input logic                                              i_rst_n,
    input logic                                              i_line_acc,
    input line_ctx_t                                         i_line_ctx,
    input logic                                              i_seg_restart_req,
    input logic      [SEGMENT_W-1:0]                         i_seg_restart_seg,
    input logic      [    LANES-1:0]                         i_lane_d_valid,
    input logic      [    LANES-1:0]                         i_lane_pix,
    input logic      [    LANES-1:0][DET_BANDS-1:0][X_W-1:0] i_lane_x,
    input logic      [    LANES-1:0]                         i_incl_valid,
    input logic      [    LANES-1:0]                         i_incl,
    input logic                                              i_win_start,
    input logic      [SEGMENT_W-1:0]                         i_win_seg,
    input logic                                              i_win_rd,
    input logic      [  RING_AW-1:0]                         i_win_addr,
    input host_req_t                                         i_host_req
);

  localparam int WINDOW_BLOCKS = 2;
  localparam int ENTRIES = WINDOW_BLOCKS + 2;
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int ENTRY_AW = addr_bits(entry_words(DET_BANDS, SEGMENTS));
  localparam int COUNT_W = $clog2(MAX_BLOCK_LINES * MAX_PIXELS + 1);

  // ==========================================================================
  // Schedule and scatter
  // ==========================================================================
  sched_t                                     sched;
  seq_ctx_t                                   ctx;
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

  scatter_formal #(
      .PIXELS     (PIXELS),
      .DET_BANDS  (DET_BANDS),
      .LANES      (LANES),
      .BLOCK_LINES(BLOCK_LINES),
      .SEGMENTS   (SEGMENTS)
  ) u_source (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_line_acc       (i_line_acc),
      .i_line_ctx       (i_line_ctx),
      .i_seg_restart_req(i_seg_restart_req),
      .i_seg_restart_seg(i_seg_restart_seg),
      .i_lane_d_valid   (i_lane_d_valid),
      .i_lane_pix       (i_lane_pix),
      .i_lane_x         (i_lane_x),
      .i_incl_valid     (i_incl_valid),
      .i_incl           (i_incl),
      .i_scat_rdata     (scat_rdata),
      .o_sched          (sched),
      .o_ctx            (ctx),
      .o_seg            (seg),
      .o_scat_rd        (scat_rd),
      .o_scat_rd_sel    (scat_rd_sel),
      .o_scat_rd_addr   (scat_rd_addr),
      .o_scat_rd_seg    (scat_rd_seg),
      .o_scat_wr        (scat_wr),
      .o_scat_wr_sel    (scat_wr_sel),
      .o_scat_wr_addr   (scat_wr_addr),
      .o_scat_wr_data   (scat_wr_data),
      .o_block_done     (block_done),
      .o_block_sel      (block_sel),
      .o_block_count    (block_count)
  );

  // ==========================================================================
  // Ring, in the statistics bench without its scatter
  // ==========================================================================
  tb_stats #(
      .DET_BANDS    (DET_BANDS),
      .BLOCK_LINES  (BLOCK_LINES),
      .WINDOW_BLOCKS(WINDOW_BLOCKS),
      .SEGMENTS     (SEGMENTS),
      .SCATTER      (1'b0)
  ) u_bench (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_line_go     (1'b0),
      .i_block_last  (1'b0),
      .o_run         (),
      .i_line_start  (sched.line_start),
      .i_block_num   (ctx.block_num),
      .i_block_first (ctx.block_first),
      .i_restart     (ctx.line.restart),
      .i_segmented   (seg.segmented),
      .i_seg_restart (seg.seg_restart),
      .i_lane_d_valid('0),
      .i_lane_pix    ('0),
      .i_lane_x      ('0),
      .i_incl_valid  ('0),
      .i_incl        ('0),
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
      .i_win_seg     (i_win_seg),
      .i_win_rd      (i_win_rd),
      .i_win_addr    (i_win_addr),
      .o_win_valid   (),
      .o_win_data    (),
      .o_win_err     (),
      .o_win_count   (),
      .o_win_mask    (),
      .o_win_blocks  (),
      .o_seg_live    (),
      .i_host_req    (i_host_req.req),
      .i_host_we     (i_host_req.we),
      .i_host_addr   (i_host_req.addr),
      .i_host_wdata  (i_host_req.wdata),
      .o_host_ack    (),
      .o_host_err    (),
      .o_host_rdata  (),
      .o_evt_valid   (),
      .o_evt_dbl     (),
      .o_evt_sweep   (),
      .i_checks_off  (1'b0)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The engine reads the window of an active segment. Reads, their
  // addresses and host requests are otherwise free.
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    assume (!i_win_start || (int'(i_win_seg) < SEGMENTS));
    assume (int'(i_win_addr) < ring_words(DET_BANDS));
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // a_one_access of every entry RAM
  logic [ENTRIES-1:0][3:0] access;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      access[e] = {
        u_bench.g_ring.u_ring.scat_rd_hit[e],
        u_bench.g_ring.u_ring.scat_wr_hit[e],
        u_bench.g_ring.u_ring.win_hit[e],
        u_bench.g_ring.u_ring.diag_hit[e]
      };
    end
  end

  always_comb begin
    if (!first_r && i_rst_n) begin
      for (int e = 0; e < ENTRIES; e++) begin
        assert ((access[e] & (access[e] - 4'd1)) == '0);
      end
    end
  end

  // ==========================================================================
  // Strengthening for induction
  // ==========================================================================
  // The pair is two distinct accumulating entries, decoded into the hot
  // vectors that steer the scatter.
  logic [ENTRY_W-1:0] pair_first;
  logic [ENTRY_W-1:0] pair_second;
  logic               pair_valid;

  assign pair_first  = u_bench.g_ring.u_ring.u_table.pair_r.first;
  assign pair_second = u_bench.g_ring.u_ring.u_table.pair_r.second;
  assign pair_valid  = u_bench.g_ring.u_ring.u_table.pair_r.valid;

  always_comb begin
    if (!first_r && i_rst_n) begin
      assert (!pair_valid || (pair_first != pair_second));
      for (int e = 0; e < ENTRIES; e++) begin
        assert (u_bench.g_ring.u_ring.u_table.first_hot_r[e] == (pair_valid && (int'(pair_first) == e)));
        assert (u_bench.g_ring.u_ring.u_table.second_hot_r[e] == (pair_valid && (int'(pair_second) == e)));
        assert (!(u_bench.g_ring.u_ring.u_table.first_hot_r[e] || u_bench.g_ring.u_ring.u_table.second_hot_r[e])
                || (u_bench.g_ring.u_ring.entry_r[e].state == ENTRY_ACCUM));
      end
    end
  end

endmodule
