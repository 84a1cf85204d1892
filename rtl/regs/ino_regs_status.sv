// ============================================================================
// ino_regs_status.sv : register read channel, counters and interrupts
// ============================================================================

module ino_regs_status
  import ino_pkg::*;
  import ino_regs_pkg::*;
  import ino_factor_pkg::*;
#(
    parameter  int PIXELS        = 1024,
    parameter  int IN_BANDS      = 256,
    parameter  int DET_BANDS     = 64,
    parameter  int LANES         = 4,
    parameter  int BLOCK_LINES   = 8,
    parameter  int WINDOW_BLOCKS = 8,
    parameter  int SEGMENTS      = 4,
    parameter  int TARGETS       = 0,
    localparam int OUTCOME_W     = $bits(fact_outcome_e),
    localparam int TW            = max2(TARGETS, 1),
    localparam int UNITS         = (TARGETS > 0) ? MAX_WINDOWS : WINDOWS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_alive,

    // AXI4-Lite read channels
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXIL_ADDR_W-1:0] i_s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   i_s_axil_arvalid,
    output logic                   o_s_axil_arready,
    output logic [AXIL_DATA_W-1:0] o_s_axil_rdata,
    output logic [            1:0] o_s_axil_rresp,
    output logic                   o_s_axil_rvalid,
    input  logic                   i_s_axil_rready,

    // Window engine
    output logic                   o_win_want,
    output logic [      UNITS-1:0] o_win_select,
    output logic [AXIL_ADDR_W-1:0] o_win_addr,
    input  logic                   i_win_grant,
    input  logic                   i_win_done,
    input  logic                   i_win_err,
    input  logic [AXIL_DATA_W-1:0] i_win_rdata,

    // Configuration read-back
    input logic                  i_enable,
    input logic                  i_host_mode,
    input logic                  i_segmented,
    input logic [ SEGMENT_W-1:0] i_upload_seg,
    input logic [  SAMPLE_W-1:0] i_sat_level,
    input logic [       D_W-1:0] i_flag_thr,
    input logic [       D_W-1:0] i_excl_thr,
    input logic [   SHIFT_W-1:0] i_load_shift,
    input logic [          31:0] i_min_count,
    input logic [AXI_ADDR_W-1:0] i_ring_base,
    input logic [          31:0] i_ring_size,
    input logic [          31:0] i_ring_tail,
    input logic [     IRQ_W-1:0] i_irq_enable,
    input logic [     IRQ_W-1:0] i_irq_clear,

    // Status
    input logic i_ready,
    input logic i_bandmap_busy,
    input logic i_mask_busy,
    input logic i_bandmap_refused,
    input logic i_bandmap_refuse,
    input logic i_table_err,
    input logic i_writer_err,
    input logic i_writer_wait,
    input logic i_active_valid,
    input logic i_active_host,
    input logic i_active_bank,
    input logic i_pending,
    input logic i_stale,
    input logic i_upload_open,
    input logic i_fact_running,
    input logic i_mode,

    // Segment status, entries from SEGMENTS up unused
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [MAX_SEGMENTS-1:0]             i_seg_valid,
    input logic [MAX_SEGMENTS-1:0]             i_seg_host,
    input logic [MAX_SEGMENTS-1:0]             i_seg_stale,
    input logic [MAX_SEGMENTS-1:0]             i_seg_pending,
    input logic [MAX_SEGMENTS-1:0]             i_seg_bank,
    input logic [MAX_SEGMENTS-1:0]             i_seg_filled,
    input logic [MAX_SEGMENTS-1:0][LIVE_W-1:0] i_seg_live,
    /* verilator lint_on UNUSEDSIGNAL */

    // Event pulses
    input logic i_line_acc,
    input logic i_drop_short,
    input logic i_drop_long,
    input logic i_drop_overrun,
    input logic i_drop_table,
    input logic i_rec_drop_full,
    input logic i_rec_drop_uncorr,
    input logic i_rec_written,
    input logic i_fact_start,
    input logic i_line_done,
    input logic i_log_uncorr,

    // Performance and ring
    input logic [31:0] i_line_period,
    input logic [31:0] i_busy_cycles,
    input logic [31:0] i_ring_head,

    // Factorization run outcome, one cycle
    input logic [OUTCOME_W-1:0] i_fact_outcome,
    input logic [  CAUSE_W-1:0] i_fact_cause,
    input logic [SEGMENT_W-1:0] i_fact_seg,

    // Matched filter, unused when TARGETS = 0
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [    DETECT_W-1:0]               i_detect,
    input logic [          TW-1:0][MF_THR_W-1:0] i_mf_thr,
    input logic [          TW-1:0][MF_THR_W-1:0] i_mf_excl_thr,
    input logic                                  i_sig_pending,
    input logic [    MF_GEN_W-1:0]               i_sig_gen,
    input logic                                  i_sig_err,
    input logic [MAX_SEGMENTS-1:0][      TW-1:0] i_seg_targets,
    input logic [MAX_SEGMENTS-1:0][MF_GEN_W-1:0] i_seg_gen,
    input logic [          TW-1:0]               i_tgt_disabled,
    input logic [          TW-1:0]               i_tgt_low_q,
    input logic [          TW-1:0]               i_tgt_range,
    input logic [          TW-1:0]               i_tgt_sig_uncorr,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic o_irq
);

  // ==========================================================================
  // Build values
  // ==========================================================================
  localparam logic [31:0] BUILD0 = {
    11'd0, 4'(WINDOW_BLOCKS), 5'(BLOCK_LINES), 4'(LANES), 8'(DET_BANDS)
  };
  localparam logic [31:0] BUILD1 = {7'd0, 9'(IN_BANDS), 4'd0, 12'(PIXELS)};
  localparam logic [31:0] SLOT_VALUE = 32'(slot_cycles(DET_BANDS, LANES));
  localparam logic [31:0] REC_VALUE = 32'(rec_base(DET_BANDS, LANES));
  localparam logic [31:0] LMIN_VALUE = 32'(line_min(PIXELS, DET_BANDS, LANES));
  localparam int RUNS_PER_LINE = runs_per_line(PIXELS, DET_BANDS, LANES);
  localparam logic [31:0] BUILD2 = {20'd0, 4'(TARGETS), 4'(RUNS_PER_LINE), 4'(SEGMENTS)};

  // ==========================================================================
  // Declarations
  // ==========================================================================
  rd_state_e                          rd_state_r;
  rd_state_e                          rd_state_nxt;
  logic           [      STATE_W-1:0] rd_state_q;
  logic                               ar_take;
  logic           [  WORD_ADDR_W-1:0] ar_word_q;
  logic           [  AXIL_ADDR_W-1:0] ar_addr_r;
  logic           [  AXIL_DATA_W-1:0] rdata_r;
  logic           [              1:0] rresp_r;
  /* verilator lint_off UNUSEDSIGNAL */
  decode_t                            rd_decode;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               rd_window;
  logic           [  AXIL_DATA_W-1:0] local_rdata;
  logic                               local_rvalid;

  logic           [        IRQ_W-1:0] irq_status_r;
  logic           [        IRQ_W-1:0] irq_status_nxt;
  logic           [        IRQ_W-1:0] irq_set;
  logic                               irq_r;
  logic                               writer_err_r;
  logic                               table_err_r;
  logic                               low_count_r;
  logic                               pivot_event;
  logic           [    OUTCOME_W-1:0] outcome_r;
  logic           [      CAUSE_W-1:0] cause_r;

  logic           [             31:0] count_r        [     COUNTERS];
  logic           [             31:0] count_next_r   [     COUNTERS];
  logic           [     COUNTERS-1:0] count_inc;
  logic           [             31:0] fact_count_r   [FACT_COUNTERS];
  logic           [FACT_COUNTERS-1:0] fact_count_inc;
  logic           [              3:0] counter_index;
  logic           [ FACT_INDEX_W-1:0] fact_index;
  logic           [     STATUS_W-1:0] status;

  logic           [    SEGMENT_W-1:0] fact_seg_r;
  logic           [    OUTCOME_W-1:0] seg_outcome_r  [     SEGMENTS];
  seg_status_t                        seg_status     [ MAX_SEGMENTS];
  seg_mf_status_t                     seg_mf_status  [ MAX_SEGMENTS];
  logic           [     DETECT_W-1:0] detect;
  logic                               mf_read;
  logic                               mf_rvalid;
  logic           [  AXIL_DATA_W-1:0] mf_rdata;
  logic                               seg_read;
  logic           [    SEGMENT_W-1:0] seg_index;

  // ==========================================================================
  // Interrupts
  // ==========================================================================
  always_comb begin
    irq_set                 = '0;
    irq_set[IRQ_LINE_DONE]  = i_line_done;
    irq_set[IRQ_LINE_DROP]  = i_drop_short | i_drop_long | i_drop_overrun | i_drop_table;
    irq_set[IRQ_UNCORR]     = i_log_uncorr;
    irq_set[IRQ_WRITER_ERR] = i_writer_err & ~writer_err_r;
    irq_set[IRQ_PIVOT]      = pivot_event;
    irq_set[IRQ_REC_DROP]   = i_rec_drop_full | i_rec_drop_uncorr;
    irq_set[IRQ_REFUSED]    = i_bandmap_refuse;
    irq_set[IRQ_TABLE_ERR]  = i_table_err & ~table_err_r;
    irq_set[IRQ_LOW_COUNT]  = i_fact_outcome == OUTCOME_LOW;
  end

  // A hardware set wins over a host clear in the same cycle
  assign irq_status_nxt = (irq_status_r & ~i_irq_clear) | irq_set;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r        <= 1'b0;
      writer_err_r <= 1'b0;
      table_err_r  <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_r        <= |(irq_status_r & i_irq_enable);
      writer_err_r <= i_writer_err;
      table_err_r  <= i_table_err;
    end
  end

  assign o_irq = irq_r;

  // ==========================================================================
  // Factorization outcome
  // ==========================================================================
  assign pivot_event = (i_fact_outcome == OUTCOME_PIVOT) || (i_fact_outcome == OUTCOME_RANGE);

  // Set by a run that ends on a low count, cleared when the next run starts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_count_r <= 1'b0;
    end else if (i_fact_outcome == OUTCOME_LOW) begin
      low_count_r <= 1'b1;
    end else if (i_fact_start) begin
      low_count_r <= 1'b0;
    end
  end

  // Last outcome, and the causes when it was a discard
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outcome_r <= OUTCOME_NONE;
      cause_r   <= '0;
    end else if (i_fact_outcome != OUTCOME_NONE) begin
      outcome_r <= i_fact_outcome;
      cause_r   <= (i_fact_outcome == OUTCOME_DISCARD) ? i_fact_cause : '0;
    end
  end

  // Segment of the last outcome, and the last outcome of each segment
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fact_seg_r <= '0;
    end else if (i_fact_outcome != OUTCOME_NONE) begin
      fact_seg_r <= i_fact_seg;
    end
  end

  for (genvar g = 0; g < SEGMENTS; g++) begin : g_seg_outcome
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        seg_outcome_r[g] <= OUTCOME_NONE;
      end else if (i_fact_outcome != OUTCOME_NONE && i_fact_seg == SEGMENT_W'(g)) begin
        seg_outcome_r[g] <= i_fact_outcome;
      end
    end
  end

  // ==========================================================================
  // Segment status words
  // ==========================================================================
  for (genvar g = 0; g < MAX_SEGMENTS; g++) begin : g_seg_status
    if (g < SEGMENTS) begin : g_used
      always_comb begin
        seg_status[g]             = '0;
        seg_status[g].outcome     = fact_outcome_e'(seg_outcome_r[g]);
        seg_status[g].live_blocks = i_seg_live[g];
        seg_status[g].filled      = i_seg_filled[g];
        seg_status[g].bank        = i_seg_bank[g];
        seg_status[g].pending     = i_seg_pending[g];
        seg_status[g].stale       = i_seg_stale[g];
        seg_status[g].host        = i_seg_host[g];
        seg_status[g].valid       = i_seg_valid[g];
      end
    end else begin : g_unused
      assign seg_status[g] = '0;
    end
  end

  // ==========================================================================
  // Matched filter
  // ==========================================================================
  if (TARGETS > 0) begin : g_mf
    for (genvar g = 0; g < MAX_SEGMENTS; g++) begin : g_seg
      if (g < SEGMENTS) begin : g_used
        always_comb begin
          seg_mf_status[g]                      = '0;
          seg_mf_status[g].generation           = i_seg_gen[g];
          seg_mf_status[g].targets[TARGETS-1:0] = i_seg_targets[g];
        end
      end else begin : g_unused
        assign seg_mf_status[g] = '0;
      end
    end

    ino_regs_mf_status #(
        .TARGETS(TARGETS)
    ) u_mf_status (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_addr          (ar_addr_r),
        .o_rvalid        (mf_rvalid),
        .o_rdata         (mf_rdata),
        .i_mf_thr        (i_mf_thr),
        .i_mf_excl_thr   (i_mf_excl_thr),
        .i_sig_pending   (i_sig_pending),
        .i_sig_gen       (i_sig_gen),
        .i_sig_err       (i_sig_err),
        .i_tgt_disabled  (i_tgt_disabled),
        .i_tgt_low_q     (i_tgt_low_q),
        .i_tgt_range     (i_tgt_range),
        .i_tgt_sig_uncorr(i_tgt_sig_uncorr)
    );

    assign mf_read = (ar_addr_r >= MF_BASE) && (ar_addr_r < MF_END);
    assign detect  = i_detect;
  end else begin : g_no_mf
    for (genvar g = 0; g < MAX_SEGMENTS; g++) begin : g_seg
      assign seg_mf_status[g] = '0;
    end
    assign mf_read   = 1'b0;
    assign mf_rvalid = 1'b0;
    assign mf_rdata  = '0;
    assign detect    = '0;
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  always_comb begin
    count_inc                     = '0;
    count_inc[CNT_LINES_ACCEPTED] = i_line_acc;
    count_inc[CNT_LINES_SHORT]    = i_drop_short;
    count_inc[CNT_LINES_LONG]     = i_drop_long;
    count_inc[CNT_LINES_OVERRUN]  = i_drop_overrun;
    count_inc[CNT_LINES_TABLE]    = i_drop_table;
    count_inc[CNT_REC_DROP_FULL]  = i_rec_drop_full;
    count_inc[CNT_REC_DROP_UNC]   = i_rec_drop_uncorr;
    count_inc[CNT_RECORDS]        = i_rec_written;
    count_inc[CNT_PIVOT_FAILS]    = pivot_event;
  end

  // Factorization counters, read through their own index
  always_comb begin
    fact_count_inc                   = '0;
    fact_count_inc[FCNT_ABORTS]      = i_fact_outcome == OUTCOME_ABORT;
    fact_count_inc[FCNT_LOW_COUNTS]  = i_fact_outcome == OUTCOME_LOW;
    fact_count_inc[FCNT_RUNS]        = i_fact_outcome == OUTCOME_GOOD;
    fact_count_inc[FCNT_RANGE_FAILS] = i_fact_outcome == OUTCOME_RANGE;
    fact_count_inc[FCNT_DISCARDS]    = i_fact_outcome == OUTCOME_DISCARD;
    fact_count_inc[FCNT_STOPS]       = i_fact_outcome == OUTCOME_STOP;
    fact_count_inc[FCNT_ABANDONS]    = i_fact_outcome == OUTCOME_ABANDON;
    fact_count_inc[FCNT_STARTS]      = i_fact_start;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < FACT_COUNTERS; k++) begin
        fact_count_r[k] <= '0;
      end
    end else begin
      for (int k = 0; k < FACT_COUNTERS; k++) begin
        if (fact_count_inc[k]) begin
          fact_count_r[k] <= fact_count_r[k] + 1'b1;
        end
      end
    end
  end

  // Each counter keeps its successor in a register of its own, so that an
  // increment strobe only selects and never waits for the carry chain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < COUNTERS; k++) begin
        count_r[k]      <= '0;
        count_next_r[k] <= 32'd1;
      end
    end else begin
      for (int k = 0; k < COUNTERS; k++) begin
        if (count_inc[k]) begin
          count_r[k]      <= count_next_r[k];
          count_next_r[k] <= count_next_r[k] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Address decode
  // ==========================================================================
  ino_regs_decode #(
      .PIXELS   (PIXELS),
      .DET_BANDS(DET_BANDS),
      .SEGMENTS (SEGMENTS),
      .TARGETS  (TARGETS),
      .WRITE    (1'b0)
  ) u_decode (
      .i_addr  (ar_addr_r),
      .o_decode(rd_decode)
  );

  // ==========================================================================
  // Read channel
  // ==========================================================================
  assign counter_index = 4'((ar_addr_r - REG_COUNTERS) >> 2);
  assign fact_index = FACT_INDEX_W'((ar_addr_r - REG_FACT_COUNTERS) >> 2);

  // Counter select over every index, the four past the counters read zero
  logic [31:0] count_read[16];

  for (genvar k = 0; k < 16; k++) begin : g_count_read
    if (k < COUNTERS) begin : g_counter
      assign count_read[k] = count_r[k];
    end else begin : g_pad
      assign count_read[k] = '0;
    end
  end

  assign status = {
    i_mode,
    low_count_r,
    i_fact_running,
    i_upload_open,
    i_stale,
    i_pending,
    i_active_bank,
    i_active_host,
    i_active_valid,
    i_writer_wait,
    i_writer_err,
    i_table_err,
    i_bandmap_refused,
    i_mask_busy,
    i_bandmap_busy,
    i_ready
  };

  // Segment status words past SEGMENTS - 1 are unmapped
  assign seg_index = ar_addr_r[2+:SEGMENT_W];
  assign seg_read = (ar_addr_r >= REG_SEG_STATUS) &&
      ({1'b0, ar_addr_r} < {1'b0, REG_SEG_STATUS} + (AXIL_ADDR_W + 1)'(4 * SEGMENTS));

  always_comb begin
    local_rvalid = 1'b1;
    local_rdata  = '0;
    if (ar_addr_r >= REG_COUNTERS && ar_addr_r < REG_BUSY_CYCLES) begin
      local_rdata = count_read[counter_index];
    end else if (ar_addr_r >= REG_FACT_COUNTERS && ar_addr_r < REG_FACT_STATUS) begin
      local_rdata = fact_count_r[fact_index];
    end else if (seg_read) begin
      local_rdata = {seg_mf_status[seg_index], seg_status[seg_index]};
    end else if (mf_read) begin
      local_rvalid = mf_rvalid;
      local_rdata  = mf_rdata;
    end else begin
      unique case (ar_addr_r)
        REG_ID:          local_rdata = ID_VALUE;
        REG_BUILD0:      local_rdata = BUILD0;
        REG_BUILD1:      local_rdata = BUILD1;
        REG_SLOT_CYCLES: local_rdata = SLOT_VALUE;
        REG_REC_BASE:    local_rdata = REC_VALUE;
        REG_LINE_MIN:    local_rdata = LMIN_VALUE;
        REG_BUILD2:      local_rdata = BUILD2;
        REG_CTRL:        local_rdata = 32'({detect, i_segmented, i_host_mode, i_enable});
        REG_CMD:         local_rdata = '0;
        REG_STATUS:      local_rdata = 32'(status);
        REG_SAT_LEVEL:   local_rdata = 32'(i_sat_level);
        REG_FLAG_THR_LO: local_rdata = i_flag_thr[31:0];
        REG_FLAG_THR_HI: local_rdata = 32'(i_flag_thr[D_W-1:32]);
        REG_EXCL_THR_LO: local_rdata = i_excl_thr[31:0];
        REG_EXCL_THR_HI: local_rdata = 32'(i_excl_thr[D_W-1:32]);
        REG_LOAD_SHIFT:  local_rdata = 32'(i_load_shift);
        REG_MIN_COUNT:   local_rdata = i_min_count;
        REG_RING_BASE:   local_rdata = i_ring_base;
        REG_RING_SIZE:   local_rdata = i_ring_size;
        REG_RING_HEAD:   local_rdata = i_ring_head;
        REG_RING_TAIL:   local_rdata = i_ring_tail;
        REG_IRQ_STATUS:  local_rdata = 32'(irq_status_r);
        REG_IRQ_ENABLE:  local_rdata = 32'(i_irq_enable);
        REG_BUSY_CYCLES: local_rdata = i_busy_cycles;
        REG_LINE_PERIOD: local_rdata = i_line_period;
        REG_FACT_STATUS: local_rdata = 32'({fact_seg_r, 1'b0, cause_r, outcome_r});
        REG_UPLOAD_SEG:  local_rdata = 32'(i_upload_seg);
        default:         local_rvalid = 1'b0;
      endcase
    end
  end

  assign o_s_axil_arready = i_alive & (rd_state_r == RD_IDLE);
  assign o_s_axil_rvalid  = (rd_state_r == RD_RESP);
  assign o_s_axil_rdata   = rdata_r;
  assign o_s_axil_rresp   = rresp_r;
  assign rd_window        = (rd_state_r == RD_DECODE) & rd_decode.window;
  assign ar_take          = o_s_axil_arready & i_s_axil_arvalid;

  always_comb begin
    rd_state_nxt = rd_state_r;
    unique case (rd_state_r)
      RD_IDLE:   rd_state_nxt = ar_take ? RD_DECODE : RD_IDLE;
      RD_DECODE: begin
        if (!rd_decode.window) begin
          rd_state_nxt = RD_RESP;
        end else if (i_win_grant) begin
          rd_state_nxt = RD_WINDOW;
        end
      end
      RD_WINDOW: rd_state_nxt = i_win_done ? RD_RESP : RD_WINDOW;
      RD_RESP:   rd_state_nxt = i_s_axil_rready ? RD_IDLE : RD_RESP;
      default:   rd_state_nxt = RD_IDLE;
    endcase
  end

  // Channel state and the address taken
  ino_tmr_reg #(
      .WIDTH      (STATE_W),
      .RESET_VALUE(RD_IDLE)
  ) u_rd_state (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (rd_state_nxt),
      .o_q    (rd_state_q)
  );

  assign rd_state_r = rd_state_e'(rd_state_q);

  ino_tmr_reg #(
      .WIDTH      (WORD_ADDR_W),
      .RESET_VALUE('0)
  ) u_ar_addr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (ar_take),
      .i_d    (i_s_axil_araddr[AXIL_ADDR_W-1:2]),
      .o_q    (ar_word_q)
  );

  assign ar_addr_r = {ar_word_q, 2'b00};

  // The response stays plain, because an upset changes bits of one response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rresp_r <= RESP_OKAY;
      rdata_r <= '0;
    end else if (rd_state_r == RD_DECODE && !rd_decode.window) begin
      rdata_r <= (rd_decode.local_reg && local_rvalid) ? local_rdata : '0;
      rresp_r <= ((rd_decode.local_reg && local_rvalid) || rd_decode.write_only) ? RESP_OKAY : RESP_SLVERR;
    end else if (rd_state_r == RD_WINDOW && i_win_done) begin
      rdata_r <= i_win_rdata;
      rresp_r <= i_win_err ? RESP_SLVERR : RESP_OKAY;
    end
  end

  assign o_win_want   = rd_window;
  assign o_win_select = rd_decode.select[UNITS-1:0];
  assign o_win_addr   = rd_decode.offset;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_rvalid_stable :
  assert property (i_rst_n && o_s_axil_rvalid && !i_s_axil_rready |=> o_s_axil_rvalid && $stable(
      o_s_axil_rdata
  ) && $stable(
      o_s_axil_rresp
  ));
  a_no_ready_in_reset :
  assert property (!i_alive |-> !o_s_axil_arready);
  a_grant_in_decode :
  assert property (i_win_grant |-> rd_window);
  a_irq_set_wins :
  assert property (i_rst_n && (|irq_set) |=> ((irq_status_r & $past(irq_set)) == $past(irq_set)));
  a_fact_seg_in_range :
  assert property (i_fact_outcome != OUTCOME_NONE |-> int'(i_fact_seg) < SEGMENTS);
  a_seg_outcome_matches_last :
  assert property (seg_status[fact_seg_r].outcome == fact_outcome_e'(outcome_r));
  a_unused_segment_unmapped :
  assert property (i_rst_n && rd_state_r == RD_DECODE && ar_addr_r >= REG_SEG_STATUS &&
                   ar_addr_r < REG_SEG_STATUS + AXIL_ADDR_W'(4 * MAX_SEGMENTS) &&
                   int'(seg_index) >= SEGMENTS |=> rresp_r == RESP_SLVERR);

  for (genvar k = 0; k < COUNTERS; k++) begin : g_count_next
    a_count_next :
    assert property (count_next_r[k] == count_r[k] + 32'd1);
  end

  initial begin
    assert ($bits(seg_status_t) + $bits(seg_mf_status_t) == AXIL_DATA_W)
    else $fatal(1, "ino_regs_status: SEG_STATUS halves do not fill the word");
    assert (RUNS_PER_LINE < 16)
    else $fatal(1, "ino_regs_status: RUNS_PER_LINE does not fit BUILD2");
  end
`endif

endmodule
