// ============================================================================
// tb_scatter.sv : scatter accumulator bench with a model pair
// ============================================================================

module tb_scatter
  import ino_pkg::*;
#(
    parameter  int   PIXELS        = 20,
    parameter  int   DET_BANDS     = 8,
    parameter  int   LANES         = 3,
    parameter  int   BLOCK_LINES   = 3,
    parameter  int   WINDOW_BLOCKS = 2,
    parameter  int   SEGMENTS      = 3,
    // 0: the pair is outside and returns its words on i_scat_rdata
    parameter  logic PAIR_MODEL    = 1'b1,
    localparam int   ENTRY_WORDS   = entry_words(DET_BANDS, SEGMENTS),
    localparam int   ENTRY_AW      = addr_bits(ENTRY_WORDS),
    localparam int   COUNT_W       = $clog2(MAX_BLOCK_LINES * MAX_PIXELS + 1)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // schedule and line context
    input  logic                            i_line_go,
    input  logic                            i_block_first,
    input  logic                            i_block_last,
    input  logic                            i_segmented,
    output logic                            o_run,
    output logic                            o_line_start,
    // lanes
    input  logic [               LANES-1:0] i_lane_d_valid,
    input  logic [               LANES-1:0] i_lane_pix,
    input  logic [ LANES*DET_BANDS*X_W-1:0] i_lane_x,
    input  logic [               LANES-1:0] i_incl_valid,
    input  logic [               LANES-1:0] i_incl,
    // pair access
    output logic                            o_scat_rd,
    output logic                            o_scat_rd_sel,
    output logic [            ENTRY_AW-1:0] o_scat_rd_addr,
    output logic [           SEGMENT_W-1:0] o_scat_rd_seg,
    input  logic [         RING_WORD_W-1:0] i_scat_rdata,
    output logic                            o_scat_wr,
    output logic                            o_scat_wr_sel,
    output logic [            ENTRY_AW-1:0] o_scat_wr_addr,
    output logic [         RING_WORD_W-1:0] o_scat_wr_data,
    output logic                            o_block_done,
    output logic                            o_block_sel,
    output logic [MAX_SEGMENTS*COUNT_W-1:0] o_block_count
);

  localparam int SC = slot_cycles(DET_BANDS, LANES);
  localparam int SCHED_TOTAL = sched_cycles(PIXELS, DET_BANDS, LANES);

  // --------------------------------------------------------------------------
  // Schedule counter
  // --------------------------------------------------------------------------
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

  assign o_run        = run_r;
  assign o_line_start = sched.line_start;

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

  // --------------------------------------------------------------------------
  // Unit under test
  // --------------------------------------------------------------------------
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

  assign o_scat_rd      = scat_rd;
  assign o_scat_rd_sel  = scat_rd_sel;
  assign o_scat_rd_addr = scat_rd_addr;
  assign o_scat_rd_seg  = scat_rd_seg;
  assign o_scat_wr      = scat_wr;
  assign o_scat_wr_sel  = scat_wr_sel;
  assign o_scat_wr_addr = scat_wr_addr;
  assign o_scat_wr_data = scat_wr_data;
  assign o_block_done   = block_done;
  assign o_block_sel    = block_sel;
  assign o_block_count  = block_count;

  // --------------------------------------------------------------------------
  // Model pair
  // --------------------------------------------------------------------------
  if (PAIR_MODEL) begin : g_pair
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

    assign scat_rdata = read_pipe_r[EDAC_RD_LAT-1];

    a_pair_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (scat_wr |-> int'(scat_wr_addr) < ENTRY_WORDS) and (scat_rd |-> int'(scat_rd_addr) < ENTRY_WORDS))
    else $error("scatter access beyond the entry");
  end else begin : g_outside_pair
    assign scat_rdata = i_scat_rdata;
  end

endmodule
