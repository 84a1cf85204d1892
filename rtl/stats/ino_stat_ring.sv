// ============================================================================
// ino_stat_ring.sv : block statistics entries and window read-out
// ============================================================================

module ino_stat_ring
  import ino_pkg::*;
#(
    parameter  int DET_BANDS     = 64,
    parameter  int WINDOW_BLOCKS = 8,
    parameter  int BLOCK_LINES   = 8,
    localparam int RING_WORDS    = ring_words(DET_BANDS),
    localparam int RING_AW       = $clog2(RING_WORDS),
    localparam int ENTRIES       = WINDOW_BLOCKS + 2,
    localparam int COUNT_W       = $clog2(MAX_BLOCK_LINES * MAX_PIXELS + 1),
    localparam int WIN_W         = STAT_W + 4
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  sched_t                                       i_sched,
    input  seq_ctx_t                                     i_ctx,
    // scatter pair access
    input  logic                                         i_scat_rd,
    input  logic                                         i_scat_rd_sel,
    input  logic      [          RING_AW-1:0]            i_scat_rd_addr,
    output logic      [      RING_WORD_W-1:0]            o_scat_rdata,
    input  logic                                         i_scat_wr,
    input  logic                                         i_scat_wr_sel,
    input  logic      [          RING_AW-1:0]            i_scat_wr_addr,
    input  logic      [      RING_WORD_W-1:0]            i_scat_wr_data,
    input  logic                                         i_block_done,
    input  logic                                         i_block_sel,
    input  logic      [          COUNT_W-1:0]            i_block_count,
    // window read-out
    input  logic                                         i_win_start,
    input  logic                                         i_win_rd,
    input  logic      [          RING_AW-1:0]            i_win_addr,
    output logic                                         o_win_valid,
    output logic      [       STAT_LANES-1:0][WIN_W-1:0] o_win_data,
    output logic                                         o_win_err,
    output logic      [                 31:0]            o_win_count,
    output logic      [MAX_WINDOW_BLOCKS-1:0]            o_win_mask,
    output logic      [                  3:0]            o_win_blocks,
    // diagnostic window
    input  host_req_t                                    i_host_req,
    output host_rsp_t                                    o_host_rsp,
    // EDAC events
    output edac_evt_t [          ENTRIES-1:0]            o_evt
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int ENTRY_CODES = 1 << ENTRY_W;

  // ==========================================================================
  // RAM side signals
  // ==========================================================================
  logic        [ENTRIES-1:0]                  ram_req;
  logic        [ENTRIES-1:0]                  ram_we;
  logic        [ENTRIES-1:0][    RING_AW-1:0] ram_addr;
  logic        [ENTRIES-1:0]                  ram_rvalid;
  logic        [ENTRIES-1:0][RING_WORD_W-1:0] ram_rdata;
  logic        [ENTRIES-1:0]                  ram_rerr;
  logic        [ENTRIES-1:0]                  ram_sweep_dbl;
  logic        [ENTRIES-1:0]                  sweep_en;

  logic        [ENTRIES-1:0]                  scat_rd_hit;
  logic        [ENTRIES-1:0]                  scat_wr_hit;
  logic        [ENTRIES-1:0]                  win_hit;
  logic        [ENTRIES-1:0]                  diag_hit;
  logic        [ENTRIES-1:0]                  owner_busy;
  logic        [RING_AW-1:0]                  diag_word;

  // ==========================================================================
  // Entry table, access steering and window snapshot
  // ==========================================================================
  ring_entry_t [ENTRIES-1:0]                  entry_r;
  logic        [ENTRY_W-1:0]                  scat_rd_entry;
  logic        [ENTRIES-1:0]                  live;
  logic        [BLOCK_W-1:0]                  snap_block;

  ino_stat_ring_table #(
      .WINDOW_BLOCKS(WINDOW_BLOCKS)
  ) u_table (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sched        (i_sched),
      .i_ctx          (i_ctx),
      .i_block_done   (i_block_done),
      .i_block_sel    (i_block_sel),
      .i_block_count  (i_block_count),
      .i_ram_rvalid   (ram_rvalid),
      .i_ram_rerr     (ram_rerr),
      .i_ram_sweep_dbl(ram_sweep_dbl),
      .i_scat_rd      (i_scat_rd),
      .i_scat_rd_sel  (i_scat_rd_sel),
      .i_scat_wr      (i_scat_wr),
      .i_scat_wr_sel  (i_scat_wr_sel),
      .o_scat_rd_hit  (scat_rd_hit),
      .o_scat_wr_hit  (scat_wr_hit),
      .o_scat_rd_entry(scat_rd_entry),
      .i_win_start    (i_win_start),
      .i_win_rd       (i_win_rd),
      .o_win_hit      (win_hit),
      .o_live         (live),
      .o_snap_block   (snap_block),
      .o_entry        (entry_r)
  );

  // Scatter read data, through a view zero-filled up to the full range of
  // its index, so that no read can pass the end of the array
  logic [ENTRY_CODES-1:0][RING_WORD_W-1:0] rdata_view;

  assign rdata_view   = (ENTRY_CODES * RING_WORD_W)'(ram_rdata);
  assign o_scat_rdata = rdata_view[scat_rd_entry];

  // ==========================================================================
  // Window read-out
  // ==========================================================================
  ino_stat_ring_window #(
      .WINDOW_BLOCKS(WINDOW_BLOCKS)
  ) u_window (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_live      (live),
      .i_snap_block(snap_block),
      .i_entry     (entry_r),
      .i_win_rd    (i_win_rd),
      .i_win_hit   (win_hit),
      .i_ram_rvalid(ram_rvalid),
      .i_ram_rdata (ram_rdata),
      .i_ram_rerr  (ram_rerr),
      .o_win_valid (o_win_valid),
      .o_win_data  (o_win_data),
      .o_win_err   (o_win_err),
      .o_win_count (o_win_count),
      .o_win_mask  (o_win_mask),
      .o_win_blocks(o_win_blocks)
  );

  // ==========================================================================
  // Diagnostic read and host window
  // ==========================================================================
  assign owner_busy = scat_rd_hit | scat_wr_hit | win_hit;

  ino_stat_ring_host #(
      .DET_BANDS    (DET_BANDS),
      .WINDOW_BLOCKS(WINDOW_BLOCKS)
  ) u_host (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_host_req  (i_host_req),
      .o_host_rsp  (o_host_rsp),
      .i_entry     (entry_r),
      .i_owner_busy(owner_busy),
      .o_diag_hit  (diag_hit),
      .o_diag_word (diag_word),
      .i_ram_rdata (ram_rdata),
      .i_ram_rerr  (ram_rerr)
  );

  // ==========================================================================
  // Entry RAMs
  // ==========================================================================
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    always_comb begin
      ram_req[e]  = scat_rd_hit[e] || scat_wr_hit[e] || win_hit[e] || diag_hit[e];
      ram_we[e]   = scat_wr_hit[e];
      sweep_en[e] = entry_r[e].state == ENTRY_COMPLETE;
      if (scat_wr_hit[e]) begin
        ram_addr[e] = i_scat_wr_addr;
      end else if (scat_rd_hit[e]) begin
        ram_addr[e] = i_scat_rd_addr;
      end else if (win_hit[e]) begin
        ram_addr[e] = i_win_addr;
      end else begin
        ram_addr[e] = diag_word;
      end
    end

    ino_edac_ram #(
        .WORDS     (RING_WORDS),
        .DATA_W    (RING_WORD_W),
        .MEM       (MEM_RING),
        .INST      (e),
        .WRITE_BACK(1),
        .SWEEP     (1)
    ) u_entry_ram (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (ram_req[e]),
        .i_we       (ram_we[e]),
        .i_addr     (ram_addr[e]),
        .i_wdata    (i_scat_wr_data),
        .i_free     (!ram_req[e]),
        .i_sweep_en (sweep_en[e]),
        .i_sweep_last (addr_bits(RING_WORDS)'(RING_WORDS - 1)),
        .o_rvalid   (ram_rvalid[e]),
        .o_rdata    (ram_rdata[e]),
        .o_rerr     (ram_rerr[e]),
        .o_evt      (o_evt[e]),
        .o_sweep_dbl(ram_sweep_dbl[e])
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (WINDOW_BLOCKS > MAX_WINDOW_BLOCKS) begin : g_window_too_large
    $error("WINDOW_BLOCKS %0d exceeds %0d", WINDOW_BLOCKS, MAX_WINDOW_BLOCKS);
  end

`ifndef SYNTHESIS
  for (genvar e = 0; e < ENTRIES; e++) begin : g_check
    a_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {scat_rd_hit[e], scat_wr_hit[e], win_hit[e], diag_hit[e]}
    ));
  end
`endif

endmodule
