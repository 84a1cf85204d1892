// ============================================================================
// ino_sequencer_tb.sv : sequencer with flat ports for cocotb
// ============================================================================

module ino_sequencer_tb
  import ino_pkg::*;
#(
  parameter int PIXELS        = 16,
  parameter int DET_BANDS     = 8,
  parameter int LANES         = 4,
  parameter int BLOCK_LINES   = 2,
  parameter int WINDOW_BLOCKS = 2,
  parameter int SEGMENTS      = 1
) (
  input  logic              i_clk,
  input  logic              i_rst_n,
  input  logic              i_line_acc,
  input  logic [TIME_W-1:0] i_time_tag,
  input  logic              i_restart,
  input  logic              i_segmented,
  input  logic              i_mode_change,
  output logic              o_gap_ok,

  // Segment restart requests
  input  logic                 i_seg_restart_req,
  input  logic [SEGMENT_W-1:0] i_seg_restart_seg,

  // Schedule
  output logic              o_run,
  output logic              o_line_start,
  output logic              o_slot_start,
  output logic [SLOT_W-1:0] o_slot,
  output logic [ CYC_W-1:0] o_cyc,

  // Context
  output logic [ TIME_W-1:0] o_time_tag,
  output logic               o_restart,
  output logic [ LINE_W-1:0] o_line_num,
  output logic [BLOCK_W-1:0] o_block_num,
  output logic [        3:0] o_line_in_block,
  output logic               o_block_first,
  output logic               o_block_last,
  output logic [EPOCH_W-1:0] o_epoch,
  output logic               o_segmented,
  output logic               o_mode_change,

  // Segment schedule
  output logic                    o_seg_segmented,
  output logic [   SEGMENT_W-1:0] o_last_seg,
  output logic [   SEGMENT_W-1:0] o_feed_seg,
  output logic [   SEGMENT_W-1:0] o_score_seg,
  output logic [   SEGMENT_W-1:0] o_scat_seg,
  output logic                    o_scat_first,
  output logic                    o_scat_last,
  output logic                    o_scat_odd,
  output logic                    o_run_start,
  output logic [   SEGMENT_W-1:0] o_run_seg,
  output logic [MAX_SEGMENTS-1:0] o_seg_restart,
  output logic [MAX_SEGMENTS-1:0] o_filled,

  // Bench counters: cycles since reset, run starts, segment restart cycles
  output logic [31:0] o_cycle,
  output logic [15:0] o_run_count,
  output logic [15:0] o_seg_restart_count,

  // Performance
  output logic [31:0] o_line_period,
  output logic [31:0] o_busy_cycles,
  output logic        o_line_done
);

  line_ctx_t  line_ctx;
  sched_t     sched;
  seq_ctx_t   ctx;
  seg_sched_t seg;

  always_comb begin
    line_ctx             = '0;
    line_ctx.time_tag    = i_time_tag;
    line_ctx.flag_thr    = D_W'(i_time_tag) ^ D_W'(48'h5A5A_0000_1234);
    line_ctx.excl_thr    = D_W'(i_time_tag >> 16);
    line_ctx.restart     = i_restart;
    line_ctx.segmented   = i_segmented;
    line_ctx.mode_change = i_mode_change;
  end

  ino_sequencer #(
    .PIXELS       (PIXELS),
    .DET_BANDS    (DET_BANDS),
    .LANES        (LANES),
    .BLOCK_LINES  (BLOCK_LINES),
    .WINDOW_BLOCKS(WINDOW_BLOCKS),
    .SEGMENTS     (SEGMENTS)
  ) u_sequencer (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_line_acc       (i_line_acc),
    .i_line_ctx       (line_ctx),
    .o_gap_ok         (o_gap_ok),
    .i_seg_restart_req(i_seg_restart_req),
    .i_seg_restart_seg(i_seg_restart_seg),
    .o_sched          (sched),
    .o_ctx            (ctx),
    .o_seg            (seg),
    .o_line_period    (o_line_period),
    .o_busy_cycles    (o_busy_cycles),
    .o_line_done      (o_line_done)
  );

  assign o_run           = sched.run;
  assign o_line_start    = sched.line_start;
  assign o_slot_start    = sched.slot_start;
  assign o_slot          = sched.slot;
  assign o_cyc           = sched.cyc;
  assign o_time_tag      = ctx.line.time_tag;
  assign o_restart       = ctx.line.restart;
  assign o_line_num      = ctx.line_num;
  assign o_block_num     = ctx.block_num;
  assign o_line_in_block = ctx.line_in_block;
  assign o_block_first   = ctx.block_first;
  assign o_block_last    = ctx.block_last;
  assign o_epoch         = ctx.epoch;
  assign o_segmented     = ctx.line.segmented;
  assign o_mode_change   = ctx.line.mode_change;
  assign o_seg_segmented = seg.segmented;
  assign o_last_seg      = seg.last_seg;
  assign o_feed_seg      = seg.feed_seg;
  assign o_score_seg     = seg.score_seg;
  assign o_scat_seg      = seg.scat_seg;
  assign o_scat_first    = seg.scat_first;
  assign o_scat_last     = seg.scat_last;
  assign o_scat_odd      = seg.scat_odd;
  assign o_run_start     = seg.run_start;
  assign o_run_seg       = seg.run_seg;
  assign o_seg_restart   = seg.seg_restart;
  assign o_filled        = seg.filled;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cycle             <= '0;
      o_run_count         <= '0;
      o_seg_restart_count <= '0;
    end else begin
      o_cycle             <= o_cycle + 1'b1;
      o_run_count         <= o_run_count + 16'(seg.run_start);
      o_seg_restart_count <= o_seg_restart_count + 16'(seg.seg_restart != '0);
    end
  end

  // Thresholds travel unchanged
  always_ff @(posedge i_clk) begin
    if (i_rst_n && sched.run) begin
      assert (ctx.line.flag_thr == (D_W'(ctx.line.time_tag) ^ D_W'(48'h5A5A_0000_1234)));
      assert (ctx.line.excl_thr == D_W'(ctx.line.time_tag >> 16));
    end
  end

endmodule
