// ============================================================================
// ino_stat_ring.sv : block statistics entries and window read-out
// ============================================================================

module ino_stat_ring
  import ino_pkg::*;
#(
    parameter  int DET_BANDS     = 64,
    parameter  int WINDOW_BLOCKS = 8,
    parameter  int BLOCK_LINES   = 8,
    parameter  int SEGMENTS      = 4,
    localparam int RING_WORDS    = ring_words(DET_BANDS),
    localparam int RING_AW       = $clog2(RING_WORDS),
    localparam int ENTRY_WORDS   = entry_words(DET_BANDS, SEGMENTS),
    localparam int ENTRY_AW      = addr_bits(ENTRY_WORDS),
    localparam int ENTRIES       = WINDOW_BLOCKS + 2,
    localparam int COUNT_W       = $clog2(MAX_BLOCK_LINES * MAX_PIXELS + 1),
    localparam int WIN_W         = STAT_W + 4
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  sched_t                                          i_sched,
    input  seq_ctx_t                                        i_ctx,
    input  seg_sched_t                                      i_seg,
    // scatter pair access
    input  logic                                            i_scat_rd,
    input  logic                                            i_scat_rd_sel,
    input  logic       [         ENTRY_AW-1:0]              i_scat_rd_addr,
    input  logic       [        SEGMENT_W-1:0]              i_scat_rd_seg,
    output logic       [      RING_WORD_W-1:0]              o_scat_rdata,
    input  logic                                            i_scat_wr,
    input  logic                                            i_scat_wr_sel,
    input  logic       [         ENTRY_AW-1:0]              i_scat_wr_addr,
    input  logic       [      RING_WORD_W-1:0]              i_scat_wr_data,
    input  logic                                            i_block_done,
    input  logic                                            i_block_sel,
    input  logic       [     MAX_SEGMENTS-1:0][COUNT_W-1:0] i_block_count,
    // window read-out
    input  logic                                            i_win_start,
    input  logic       [        SEGMENT_W-1:0]              i_win_seg,
    input  logic                                            i_win_rd,
    input  logic       [          RING_AW-1:0]              i_win_addr,
    output logic                                            o_win_valid,
    output logic       [       STAT_LANES-1:0][  WIN_W-1:0] o_win_data,
    output logic                                            o_win_err,
    output logic       [                 31:0]              o_win_count,
    output logic       [MAX_WINDOW_BLOCKS-1:0]              o_win_mask,
    output logic       [                  3:0]              o_win_blocks,
    output logic       [     MAX_SEGMENTS-1:0][        3:0] o_seg_live,
    // diagnostic window
    input  host_req_t                                       i_host_req,
    output host_rsp_t                                       o_host_rsp,
    // EDAC events
    output edac_evt_t  [          ENTRIES-1:0]              o_evt
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int ENTRY_CODES = 1 << ENTRY_W;
  localparam logic [ENTRY_AW-1:0] SWEEP_LAST_GLOBAL = ENTRY_AW'(RING_WORDS - 1);
  localparam logic [ENTRY_AW-1:0] SWEEP_LAST_SEGMENTED = ENTRY_AW'(ENTRY_WORDS - 1);

  localparam region_base_t REGION_BASE = region_bases(DET_BANDS, SEGMENTS);

  // Region of an entry word, by compares with the region bases
  function automatic logic [SEGMENT_W-1:0] region_of(input logic [ENTRY_AW-1:0] word);
    logic [SEGMENT_W-1:0] region;
    region = '0;
    for (int g = 1; g < SEGMENTS; g++) begin
      if (word >= REGION_BASE[g][ENTRY_AW-1:0]) begin
        region = SEGMENT_W'(g);
      end
    end
    return region;
  endfunction

  // ==========================================================================
  // RAM side signals
  // ==========================================================================
  logic        [  ENTRIES-1:0]                                     ram_req;
  logic        [  ENTRIES-1:0]                                     ram_we;
  logic        [  ENTRIES-1:0][    ENTRY_AW-1:0]                   ram_addr;
  logic        [  ENTRIES-1:0]                                     ram_rvalid;
  logic        [  ENTRIES-1:0][ RING_WORD_W-1:0]                   ram_rdata;
  logic        [  ENTRIES-1:0]                                     ram_rerr;
  logic        [  ENTRIES-1:0]                                     ram_sweep_dbl;
  edac_evt_t   [  ENTRIES-1:0]                                     ram_evt;
  logic        [  ENTRIES-1:0]                                     sweep_en;
  logic        [ ENTRY_AW-1:0]                                     sweep_last;

  logic        [  ENTRIES-1:0]                                     scat_rd_hit;
  logic        [  ENTRIES-1:0]                                     scat_wr_hit;
  logic        [  ENTRIES-1:0]                                     win_hit;
  logic        [  ENTRIES-1:0]                                     diag_hit;
  logic        [  ENTRIES-1:0]                                     owner_busy;
  logic        [ ENTRY_AW-1:0]                                     diag_word;
  logic        [ ENTRY_AW-1:0]                                     win_addr;

  // ==========================================================================
  // Entry table, access steering and window snapshot
  // ==========================================================================
  ring_entry_t [  ENTRIES-1:0]                                     entry_r;
  logic        [  ENTRIES-1:0][    SEGMENTS-1:0][RING_COUNT_W-1:0] count_r;
  logic        [  ENTRIES-1:0][    SEGMENTS-1:0]                   dead_r;
  logic        [  ENTRIES-1:0][    SEGMENTS-1:0]                   bad;
  logic        [  ENTRIES-1:0][RING_COUNT_W-1:0]                   live_count;
  logic        [  ENTRY_W-1:0]                                     scat_rd_entry;
  logic        [  ENTRIES-1:0]                                     live;
  logic        [  BLOCK_W-1:0]                                     snap_block;
  logic        [SEGMENT_W-1:0]                                     snap_seg;
  logic                                                            segmented;
  logic        [  ENTRIES-1:0][    SEGMENTS-1:0]                   sweep_bad_r;

  ino_stat_ring_table #(
      .WINDOW_BLOCKS(WINDOW_BLOCKS),
      .SEGMENTS     (SEGMENTS)
  ) u_table (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sched        (i_sched),
      .i_ctx          (i_ctx),
      .i_seg          (i_seg),
      .i_block_done   (i_block_done),
      .i_block_sel    (i_block_sel),
      .i_block_count  (i_block_count),
      .i_bad          (bad),
      .i_sweep_bad    (sweep_bad_r),
      .i_scat_rd      (i_scat_rd),
      .i_scat_rd_sel  (i_scat_rd_sel),
      .i_scat_wr      (i_scat_wr),
      .i_scat_wr_sel  (i_scat_wr_sel),
      .o_scat_rd_hit  (scat_rd_hit),
      .o_scat_wr_hit  (scat_wr_hit),
      .o_scat_rd_entry(scat_rd_entry),
      .i_win_start    (i_win_start),
      .i_win_seg      (i_win_seg),
      .i_win_rd       (i_win_rd),
      .o_win_hit      (win_hit),
      .o_live         (live),
      .o_snap_block   (snap_block),
      .o_snap_seg     (snap_seg),
      .o_live_count   (live_count),
      .o_entry        (entry_r),
      .o_count        (count_r),
      .o_dead         (dead_r),
      .o_segmented    (segmented),
      .o_seg_live     (o_seg_live)
  );

  // ==========================================================================
  // Regions of the reads
  // ==========================================================================
  // The region of each owner read travels with it to its error flag,
  // triplicated because it picks the region that dies.
  logic [ENTRIES-1:0][SEGMENT_W-1:0] issue_seg;
  logic [EDAC_RD_LAT-1:0][ENTRIES-1:0][SEGMENT_W-1:0] read_seg_d;
  logic [SEGMENT_W-1:0] diag_seg;

  assign diag_seg = region_of(diag_word);

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (scat_rd_hit[e]) begin
        issue_seg[e] = i_scat_rd_seg;
      end else if (win_hit[e]) begin
        issue_seg[e] = snap_seg;
      end else begin
        issue_seg[e] = diag_seg;
      end
    end
  end

  ino_tmr_reg #(
      .WIDTH      (EDAC_RD_LAT * ENTRIES * SEGMENT_W),
      .RESET_VALUE('0)
  ) u_read_seg_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    ({read_seg_d[EDAC_RD_LAT-2:0], issue_seg}),
      .o_q    (read_seg_d)
  );

  // A walker double is placed by the address of its event. The event stays
  // quiet for a word that is already held, and such a word was found since
  // its entry last wrote it, so its region is dead already. The global mode
  // sweeps region 0 alone and takes the flag at once, as before.
  //
  // In the segmented mode the region is registered first, to keep the
  // address compare off the table's next state, and it then hits a complete
  // entry only. The register stays plain like the event it comes from.
  logic [ENTRIES-1:0]               sweep_report;
  logic [ENTRIES-1:0][SEGMENTS-1:0] sweep_bad_nxt;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      sweep_report[e]  = ram_evt[e].valid && ram_evt[e].dbl && ram_evt[e].sweep;
      sweep_bad_nxt[e] = '0;
      if (segmented && ram_sweep_dbl[e] && sweep_report[e]) begin
        sweep_bad_nxt[e] = SEGMENTS'(1) << region_of(ENTRY_AW'(ram_evt[e].addr));
      end
      bad[e] = '0;
      if (ram_rvalid[e] && ram_rerr[e]) begin
        bad[e] = SEGMENTS'(1) << read_seg_d[EDAC_RD_LAT-1][e];
      end
      if (!segmented && ram_sweep_dbl[e]) begin
        bad[e] = bad[e] | SEGMENTS'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_bad_r <= '0;
    end else begin
      sweep_bad_r <= sweep_bad_nxt;
    end
  end

  // Scatter read data, through a view zero-filled up to the full range of
  // its index, so that no read can pass the end of the array
  logic [ENTRY_CODES-1:0][RING_WORD_W-1:0] rdata_view;

  assign rdata_view   = (ENTRY_CODES * RING_WORD_W)'(ram_rdata);
  assign o_scat_rdata = rdata_view[scat_rd_entry];

  // ==========================================================================
  // Window read-out
  // ==========================================================================
  logic [ENTRY_AW-1:0] win_base;

  // Region base of the run, a table entry held from the window start
  ino_tmr_reg #(
      .WIDTH      (ENTRY_AW),
      .RESET_VALUE('0)
  ) u_win_base_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_win_start),
      .i_d    (REGION_BASE[i_win_seg][ENTRY_AW-1:0]),
      .o_q    (win_base)
  );

  assign win_addr = win_base + ENTRY_AW'(i_win_addr);

  ino_stat_ring_window #(
      .WINDOW_BLOCKS(WINDOW_BLOCKS)
  ) u_window (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_live      (live),
      .i_snap_block(snap_block),
      .i_entry     (entry_r),
      .i_live_count(live_count),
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
      .WINDOW_BLOCKS(WINDOW_BLOCKS),
      .SEGMENTS     (SEGMENTS)
  ) u_host (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_host_req  (i_host_req),
      .o_host_rsp  (o_host_rsp),
      .i_entry     (entry_r),
      .i_count     (count_r),
      .i_dead      (dead_r),
      .i_owner_busy(owner_busy),
      .o_diag_hit  (diag_hit),
      .o_diag_word (diag_word),
      .i_ram_rdata (ram_rdata),
      .i_ram_rerr  (ram_rerr)
  );

  // ==========================================================================
  // Entry RAMs
  // ==========================================================================
  // The walker of the global mode stays in region 0
  assign sweep_last = segmented ? SWEEP_LAST_SEGMENTED : SWEEP_LAST_GLOBAL;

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
        ram_addr[e] = win_addr;
      end else begin
        ram_addr[e] = diag_word;
      end
    end

    assign o_evt[e] = ram_evt[e];

    ino_edac_ram #(
        .WORDS     (ENTRY_WORDS),
        .DATA_W    (RING_WORD_W),
        .MEM       (MEM_RING),
        .INST      (e),
        .WRITE_BACK(1),
        .SWEEP     (1)
    ) u_entry_ram (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_req       (ram_req[e]),
        .i_we        (ram_we[e]),
        .i_addr      (ram_addr[e]),
        .i_wdata     (i_scat_wr_data),
        .i_free      (!ram_req[e]),
        .i_sweep_en  (sweep_en[e]),
        .i_sweep_last(sweep_last),
        .o_rvalid    (ram_rvalid[e]),
        .o_rdata     (ram_rdata[e]),
        .o_rerr      (ram_rerr[e]),
        .o_evt       (ram_evt[e]),
        .o_sweep_dbl (ram_sweep_dbl[e])
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (WINDOW_BLOCKS > MAX_WINDOW_BLOCKS) begin : g_window_too_large
    $error("WINDOW_BLOCKS %0d exceeds %0d", WINDOW_BLOCKS, MAX_WINDOW_BLOCKS);
  end

  if (SEGMENTS < 1 || SEGMENTS > MAX_SEGMENTS) begin : g_segments_range
    $error("SEGMENTS %0d outside 1 to %0d", SEGMENTS, MAX_SEGMENTS);
  end

`ifndef SYNTHESIS
  for (genvar e = 0; e < ENTRIES; e++) begin : g_check
    a_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {scat_rd_hit[e], scat_wr_hit[e], win_hit[e], diag_hit[e]}
    ));

    a_read_region :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_req[e] && !ram_we[e] |-> region_of(
        ram_addr[e]
    ) == issue_seg[e])
    else $error("entry %0d read outside the region it reports", e);
  end

  a_window_in_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_win_rd |-> int'(i_win_addr) < RING_WORDS);
`endif

endmodule
