// ============================================================================
// scatter_formal.sv : proof harness, scatter chains on the sequencer schedule
// ============================================================================

module scatter_formal
  import ino_pkg::*;
#(
    parameter  int PIXELS      = 16,
    parameter  int DET_BANDS   = 8,
    parameter  int LANES       = 4,
    parameter  int BLOCK_LINES = 2,
    parameter  int SEGMENTS    = 2,
    localparam int ENTRY_AW    = addr_bits(entry_words(DET_BANDS, SEGMENTS)),
    localparam int COUNT_W     = $clog2(MAX_BLOCK_LINES * MAX_PIXELS + 1)
) (
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,
    input  logic                                                  i_line_acc,
    input  line_ctx_t                                             i_line_ctx,
    input  logic                                                  i_seg_restart_req,
    input  logic       [       SEGMENT_W-1:0]                     i_seg_restart_seg,
    input  logic       [           LANES-1:0]                     i_lane_d_valid,
    input  logic       [           LANES-1:0]                     i_lane_pix,
    input  logic       [           LANES-1:0][DET_BANDS-1:0][X_W-1:0] i_lane_x,
    input  logic       [           LANES-1:0]                     i_incl_valid,
    input  logic       [           LANES-1:0]                     i_incl,
    input  logic       [     RING_WORD_W-1:0]                     i_scat_rdata,
    output sched_t                                                o_sched,
    output seq_ctx_t                                              o_ctx,
    output seg_sched_t                                            o_seg,
    output logic                                                  o_scat_rd,
    output logic                                                  o_scat_rd_sel,
    output logic       [        ENTRY_AW-1:0]                     o_scat_rd_addr,
    output logic       [       SEGMENT_W-1:0]                     o_scat_rd_seg,
    output logic                                                  o_scat_wr,
    output logic                                                  o_scat_wr_sel,
    output logic       [        ENTRY_AW-1:0]                     o_scat_wr_addr,
    output logic       [     RING_WORD_W-1:0]                     o_scat_wr_data,
    output logic                                                  o_block_done,
    output logic                                                  o_block_sel,
    output logic       [    MAX_SEGMENTS-1:0][  COUNT_W-1:0]      o_block_count
);

  localparam int SLOTS = slots_per_line(PIXELS, LANES);
  localparam int RING_WORDS = ring_words(DET_BANDS);
  localparam logic FINAL_SEL = 1'((BLOCK_LINES * SLOTS - 1) % 2);

  // ==========================================================================
  // Schedule
  // ==========================================================================
  // The sequencer harness brings the ingest's rules on accepted lines and
  // its own proven schedule properties, which the induction uses here.
  sequencer_formal #(
      .PIXELS     (PIXELS),
      .DET_BANDS  (DET_BANDS),
      .LANES      (LANES),
      .BLOCK_LINES(BLOCK_LINES),
      .SEGMENTS   (SEGMENTS)
  ) u_schedule (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_line_acc       (i_line_acc),
      .i_line_ctx       (i_line_ctx),
      .i_seg_restart_req(i_seg_restart_req),
      .i_seg_restart_seg(i_seg_restart_seg)
  );

  assign o_sched = u_schedule.sched;
  assign o_ctx   = u_schedule.ctx;
  assign o_seg   = u_schedule.seg;

  // ==========================================================================
  // Scatter
  // ==========================================================================
  ino_scatter_accum #(
      .PIXELS       (PIXELS),
      .DET_BANDS    (DET_BANDS),
      .LANES        (LANES),
      .BLOCK_LINES  (BLOCK_LINES),
      .WINDOW_BLOCKS(2),
      .SEGMENTS     (SEGMENTS)
  ) u_scatter (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_sched       (o_sched),
      .i_ctx         (o_ctx),
      .i_seg         (o_seg),
      .i_lane_d_valid(i_lane_d_valid),
      .i_lane_pix    (i_lane_pix),
      .i_lane_x      (i_lane_x),
      .i_incl_valid  (i_incl_valid),
      .i_incl        (i_incl),
      .o_scat_rd     (o_scat_rd),
      .o_scat_rd_sel (o_scat_rd_sel),
      .o_scat_rd_addr(o_scat_rd_addr),
      .o_scat_rd_seg (o_scat_rd_seg),
      .i_scat_rdata  (i_scat_rdata),
      .o_scat_wr     (o_scat_wr),
      .o_scat_wr_sel (o_scat_wr_sel),
      .o_scat_wr_addr(o_scat_wr_addr),
      .o_scat_wr_data(o_scat_wr_data),
      .o_block_done  (o_block_done),
      .o_block_sel   (o_block_sel),
      .o_block_count (o_block_count)
  );

  // ==========================================================================
  // Chain end of the scatter's own checks
  // ==========================================================================
  logic                    first_r = 1'b1;
  logic                    slot_go;
  logic                    slot_capture;
  logic                    block_last;
  logic                    seg_last_r;
  logic                    chain_end_r;

  assign slot_go      = u_scatter.slot_go;
  assign slot_capture = u_scatter.slot_capture;
  assign block_last   = u_scatter.line_pos_r.block_last;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!i_rst_n) begin
      seg_last_r    <= 1'b0;
      chain_end_r   <= 1'b0;
    end else begin
      if (slot_capture) begin
        seg_last_r <= o_seg.scat_last;
      end
      chain_end_r <= slot_go && block_last && seg_last_r;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (!first_r && i_rst_n) begin
      // a_chain_end: the last slot of every segment writes the final entry
      assert (!chain_end_r || (u_scatter.counter_r.sel == FINAL_SEL));

      // a_block_sel and a_pair_port
      assert (!o_block_done || (o_block_sel == FINAL_SEL));
      assert (!(o_scat_rd && o_scat_wr && (o_scat_rd_sel == o_scat_wr_sel)));
    end
  end

  // ==========================================================================
  // Strengthening for induction
  // ==========================================================================
  // Slot fields are taken at cycle START_CYC of the slot before the one
  // that starts their word counter, in the cycle that starts the counter of
  // the slot before. held_slot is the last slot that took fields or started
  // the counter, and age counts the cycles since.
  localparam int SC = slot_cycles(DET_BANDS, LANES);
  localparam int SCAT_OFFSET = scatter_offset(DET_BANDS, LANES);
  localparam int START_CYC = SCAT_OFFSET % SC;
  localparam int FIRST_Q = 2 + SCAT_OFFSET / SC;
  localparam int LAST_Q = SLOTS + 1 + SCAT_OFFSET / SC;

  int   held_slot;
  int   age;
  logic held;
  logic counting;

  always_comb begin
    if (int'(o_sched.cyc) > START_CYC) begin
      held_slot = int'(o_sched.slot);
      age       = int'(o_sched.cyc) - START_CYC;
    end else begin
      held_slot = int'(o_sched.slot) - 1;
      age       = int'(o_sched.cyc) + SC - START_CYC;
    end
    held     = o_sched.run && (held_slot >= FIRST_Q - 1) && (held_slot <= LAST_Q - 1);
    counting = o_sched.run && (held_slot >= FIRST_Q) && (held_slot <= LAST_Q)
               && (age <= RING_WORDS);
  end

  // Feed walk of the sequencer: segment and slots left at pixel slot q
  function automatic int walk_seg(input int q, input logic segmented);
    int seg;
    seg = 0;
    if (segmented) begin
      for (int g = 1; g < SEGMENTS; g++) begin
        if (q >= seg_first_slot(SLOTS, SEGMENTS, g)) begin
          seg = g;
        end
      end
    end
    return seg;
  endfunction

  function automatic int walk_left(input int q, input logic segmented);
    int left;
    if (q >= SLOTS) begin
      return 0;
    end
    if (!segmented) begin
      return SLOTS - q;
    end
    left = 0;
    for (int g = 0; g < SEGMENTS; g++) begin
      if (q >= seg_first_slot(SLOTS, SEGMENTS, g)) begin
        left = seg_first_slot(SLOTS, SEGMENTS, g) + seg_slots(SLOTS, SEGMENTS, g) - q;
      end
    end
    return left;
  endfunction

  int   slot;
  logic mode;

  assign slot = int'(o_sched.slot);
  assign mode = o_seg.segmented;

  always_comb begin
    if (!first_r && i_rst_n && o_sched.run) begin
      assert (int'(u_schedule.u_sequencer.u_segments.slot_r.feed.seg) == walk_seg(slot, mode));
      assert (int'(u_schedule.u_sequencer.u_segments.slot_r.feed.left) == walk_left(slot, mode));
      assert ((slot < 1) || (u_schedule.u_sequencer.u_segments.slot_r.score.last
                             == (walk_left(slot - 1, mode) == 1)));
      assert ((slot < 2) || (o_seg.scat_last == (walk_left(slot - 2, mode) == 1)));
    end
  end

  always_comb begin
    if (!first_r && i_rst_n) begin
      assert (o_ctx.block_last == (int'(o_ctx.line_in_block) == BLOCK_LINES - 1));
      assert (!o_sched.run || o_sched.line_start
              || (u_scatter.line_pos_r == {o_ctx.block_first, o_ctx.block_last}));
      assert (!(o_sched.run && (int'(o_sched.slot) == LAST_Q - 1)) || o_seg.scat_last);

      // Held fields
      assert (!(held && block_last && seg_last_r) || u_scatter.slot_seg_r.odd);
      assert (!(held && (held_slot == LAST_Q - 1)) || seg_last_r);

      // Word counter
      assert (u_scatter.counter_r.run == counting);
      if (counting) begin
        assert (int'(u_scatter.counter_r.word) == age - 1);
        assert (u_scatter.counter_r.block_end == (block_last && (held_slot == LAST_Q)));
        assert (!u_scatter.counter_r.block_end || (u_scatter.counter_r.sel == FINAL_SEL));
      end
    end
  end

endmodule
