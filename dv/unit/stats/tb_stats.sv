// ============================================================================
// tb_stats.sv : scatter and ring bench, each unit alone or both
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
    // Units of the bench. Without the scatter the ports drive the pair
    // access, and without the ring a model pair answers the scatter.
    parameter  bit SCATTER       = 1'b1,
    parameter  bit RING          = 1'b1,
    localparam int RING_WORDS    = ring_words(DET_BANDS),
    localparam int RING_AW       = $clog2(RING_WORDS),
    localparam int ENTRY_WORDS   = entry_words(DET_BANDS, SEGMENTS),
    localparam int ENTRY_AW      = addr_bits(ENTRY_WORDS),
    localparam int ENTRIES       = WINDOW_BLOCKS + 2,
    localparam int WIN_W         = STAT_W + 4
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // line schedule of the scatter
    input  logic                                 i_line_go,
    input  logic                                 i_block_last,
    output logic                                 o_run,
    // line context, with the line start of a ring alone
    input  logic                                 i_line_start,
    input  logic [                  BLOCK_W-1:0] i_block_num,
    input  logic                                 i_block_first,
    input  logic                                 i_restart,
    input  logic                                 i_segmented,
    input  logic [             MAX_SEGMENTS-1:0] i_seg_restart,
    // lanes
    input  logic [                    LANES-1:0] i_lane_d_valid,
    input  logic [                    LANES-1:0] i_lane_pix,
    input  logic [      LANES*DET_BANDS*X_W-1:0] i_lane_x,
    input  logic [                    LANES-1:0] i_incl_valid,
    input  logic [                    LANES-1:0] i_incl,
    // pair access of a ring alone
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
    output logic [                  ENTRIES-1:0] o_evt_sweep,
    // assertions of the block count register held off
    input  logic                                 i_checks_off
);

  // --------------------------------------------------------------------------
  // Pair access, block ends and events
  // --------------------------------------------------------------------------
  logic                                           line_start;
  logic                                           scat_rd;
  logic                                           scat_rd_sel;
  logic      [    ENTRY_AW-1:0]                   scat_rd_addr;
  logic      [   SEGMENT_W-1:0]                   scat_rd_seg;
  logic      [ RING_WORD_W-1:0]                   scat_rdata;
  logic                                           scat_wr;
  logic                                           scat_wr_sel;
  logic      [    ENTRY_AW-1:0]                   scat_wr_addr;
  logic      [ RING_WORD_W-1:0]                   scat_wr_data;
  logic                                           block_done;
  logic                                           block_sel;
  logic      [MAX_SEGMENTS-1:0][RING_COUNT_W-1:0] block_count;
  edac_evt_t [     ENTRIES-1:0]                   evt;

  assign o_scat_rdata = scat_rdata;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_evt
    assign o_evt_valid[e] = evt[e].valid;
    assign o_evt_dbl[e]   = evt[e].dbl;
    assign o_evt_sweep[e] = evt[e].sweep;
  end

  // --------------------------------------------------------------------------
  // Scatter on the line schedule
  // --------------------------------------------------------------------------
  if (SCATTER) begin : g_scatter
    localparam int SC = slot_cycles(DET_BANDS, LANES);
    localparam int SCHED_TOTAL = sched_cycles(PIXELS, DET_BANDS, LANES);

    sched_t                  sched;
    seq_ctx_t                ctx;
    seg_sched_t              seg;
    logic       [      31:0] sched_count_r;
    logic       [SLOT_W-1:0] slot_r;
    logic       [ CYC_W-1:0] cyc_r;
    logic                    run_r;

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
      ctx.block_first  = i_block_first;
      ctx.block_last   = i_block_last;
    end

    assign o_run      = run_r;
    assign line_start = sched.line_start;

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
        .i_segmented  (i_segmented),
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

`ifndef SYNTHESIS
    // The negative control of the count upsets flips one bit in every copy on
    // purpose, so the register's own assertions are held off until the reset
    // that follows it.
    always @(i_checks_off) begin
      if (i_checks_off === 1'b1) begin
        $assertkill(0, u_accum.u_count_reg);
      end else begin
        $asserton(0, u_accum.u_count_reg);
      end
    end
`endif
  end else begin : g_driven_scatter
    assign o_run        = 1'b0;
    assign line_start   = i_line_start;
    assign scat_rd      = i_scat_rd;
    assign scat_rd_sel  = i_scat_rd_sel;
    assign scat_rd_addr = i_scat_rd_addr;
    assign scat_rd_seg  = i_scat_rd_seg;
    assign scat_wr      = i_scat_wr;
    assign scat_wr_sel  = i_scat_wr_sel;
    assign scat_wr_addr = i_scat_wr_addr;
    assign scat_wr_data = i_scat_wr_data;
    assign block_done   = i_block_done;
    assign block_sel    = i_block_sel;
    assign block_count  = i_block_count;
  end

  // --------------------------------------------------------------------------
  // Ring
  // --------------------------------------------------------------------------
  if (RING) begin : g_ring
    sched_t                             sched;
    seq_ctx_t                           ctx;
    seg_sched_t                         seg;
    host_req_t                          host_req;
    host_rsp_t                          host_rsp;
    logic       [MAX_SEGMENTS-1:0][3:0] seg_live;

    always_comb begin
      sched              = '0;
      sched.run          = 1'b1;
      sched.line_start   = line_start;
      ctx                = '0;
      ctx.block_num      = i_block_num;
      ctx.block_first    = i_block_first;
      ctx.line.restart   = i_restart;
      ctx.line.segmented = i_segmented;
      seg                = '0;
      seg.segmented      = i_segmented;
      seg.last_seg       = i_segmented ? SEGMENT_W'(SEGMENTS - 1) : '0;
      seg.seg_restart    = line_start ? i_seg_restart : '0;
      host_req           = '0;
      host_req.req       = i_host_req;
      host_req.we        = i_host_we;
      host_req.addr      = i_host_addr;
      host_req.wdata     = i_host_wdata;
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
  end else begin : g_pair
    // Both entries are filled with noise at the first line of a block, and
    // a cycle without a read returns noise, so a slot that should read
    // nothing and does shows in the result. Word {sel, address} is at
    // sel x ENTRY_WORDS + address.
    logic [RING_WORD_W-1:0] pair_mem   [2*ENTRY_WORDS];
    logic [RING_WORD_W-1:0] read_pipe_r[  EDAC_RD_LAT];

    function automatic logic [RING_WORD_W-1:0] noise();
      return {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    endfunction

    always_ff @(posedge i_clk) begin
      if (i_line_go && i_block_first) begin
        for (int w = 0; w < 2 * ENTRY_WORDS; w++) begin
          pair_mem[w] <= noise();
        end
      end else if (scat_wr) begin
        pair_mem[int'(scat_wr_sel)*ENTRY_WORDS+int'(scat_wr_addr)] <= scat_wr_data;
      end
      read_pipe_r[0] <= scat_rd ? pair_mem[int'(scat_rd_sel)*ENTRY_WORDS+int'(scat_rd_addr)]
                                : noise();
      for (int k = 1; k < EDAC_RD_LAT; k++) begin
        read_pipe_r[k] <= read_pipe_r[k-1];
      end
    end

    assign scat_rdata   = read_pipe_r[EDAC_RD_LAT-1];
    assign evt          = '0;
    assign o_win_valid  = 1'b0;
    assign o_win_data   = '0;
    assign o_win_err    = 1'b0;
    assign o_win_count  = '0;
    assign o_win_mask   = '0;
    assign o_win_blocks = '0;
    assign o_seg_live   = '0;
    assign o_host_ack   = 1'b0;
    assign o_host_err   = 1'b0;
    assign o_host_rdata = '0;

    a_pair_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (scat_wr |-> int'(scat_wr_addr) < ENTRY_WORDS) and (scat_rd |-> int'(scat_rd_addr) < ENTRY_WORDS))
    else $error("scatter access beyond the entry");
  end

endmodule
