// ============================================================================
// ino_scatter_accum.sv : block scatter into the accumulating ring pair
// ============================================================================

module ino_scatter_accum
  import ino_pkg::*;
#(
    parameter  int PIXELS        = 1024,
    parameter  int DET_BANDS     = 64,
    parameter  int LANES         = 4,
    parameter  int BLOCK_LINES   = 8,
    parameter  int WINDOW_BLOCKS = 8,
    parameter  int SEGMENTS      = 4,
    localparam int RING_WORDS    = ring_words(DET_BANDS),
    localparam int RING_AW       = $clog2(RING_WORDS),
    localparam int ENTRY_AW      = addr_bits(entry_words(DET_BANDS, SEGMENTS)),
    localparam int COUNT_W       = $clog2(MAX_BLOCK_LINES * MAX_PIXELS + 1)
) (
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,
    input  sched_t                                                i_sched,
    input  seq_ctx_t                                              i_ctx,
    input  seg_sched_t                                            i_seg,
    input  logic       [       LANES-1:0]                         i_lane_d_valid,
    input  logic       [       LANES-1:0]                         i_lane_pix,
    input  logic       [       LANES-1:0][DET_BANDS-1:0][X_W-1:0] i_lane_x,
    input  logic       [       LANES-1:0]                         i_incl_valid,
    input  logic       [       LANES-1:0]                         i_incl,
    // ring pair access
    output logic                                                  o_scat_rd,
    output logic                                                  o_scat_rd_sel,
    output logic       [    ENTRY_AW-1:0]                         o_scat_rd_addr,
    output logic       [   SEGMENT_W-1:0]                         o_scat_rd_seg,
    input  logic       [ RING_WORD_W-1:0]                         i_scat_rdata,
    output logic                                                  o_scat_wr,
    output logic                                                  o_scat_wr_sel,
    output logic       [    ENTRY_AW-1:0]                         o_scat_wr_addr,
    output logic       [ RING_WORD_W-1:0]                         o_scat_wr_data,
    output logic                                                  o_block_done,
    output logic                                                  o_block_sel,
    output logic       [MAX_SEGMENTS-1:0][  COUNT_W-1:0]          o_block_count
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int W_WORDS = w_words(DET_BANDS);
  localparam int SC = slot_cycles(DET_BANDS, LANES);
  localparam int SLOTS = slots_per_line(PIXELS, LANES);
  localparam int SCAT_OFFSET = scatter_offset(DET_BANDS, LANES);
  localparam int START_SLOT = SCAT_OFFSET / SC;
  localparam int START_CYC = SCAT_OFFSET % SC;
  localparam int FIRST_Q = 2 + START_SLOT;
  localparam int LAST_Q = SLOTS + 1 + START_SLOT;
  localparam int BAND_IDX_W = $clog2(MAX_DET_BANDS);
  localparam int IDX_W = BAND_IDX_W + 1;
  localparam int PROD_W = 2 * X_W;
  localparam int SUM_W = PROD_W + $clog2(LANES + 1);
  localparam int LANE_CNT_W = $clog2(LANES + 1);
  localparam int LOW_W = STAT_W / 2 - 2;
  localparam int HIGH_W = STAT_W - LOW_W;
  localparam int FRESH_COPIES = 8;

  // Entry that a single chain over the whole block writes last, where every
  // segment's chain ends as well
  localparam logic FINAL_SEL = 1'((BLOCK_LINES * SLOTS - 1) % 2);

  // Region base address of each segment
  localparam region_base_t REGION_BASE = region_bases(DET_BANDS, SEGMENTS);

  // Pipeline taps, counted from the word counter stage. The word counter is
  // followed by the index register, the operand register, MUL_LAT
  // multiplier stages and the lane sum. Read data is registered once on
  // arrival, and the ring word is then added in two halves.
  localparam int ADD_DELAY = 2 + MUL_LAT + 1;
  localparam int READ_DELAY = ADD_DELAY - EDAC_RD_LAT - 1;
  localparam int WRITE_DELAY = ADD_DELAY + 2;

  // ==========================================================================
  // Slot timing
  // ==========================================================================
  // Block position of the line (TMR)
  typedef struct packed {
    logic block_first;
    logic block_last;
  } line_pos_t;

  line_pos_t line_pos_nxt;
  line_pos_t line_pos_r;

  assign line_pos_nxt = '{block_first: i_ctx.block_first, block_last: i_ctx.block_last};

  ino_tmr_reg #(
      .WIDTH      ($bits(line_pos_t)),
      .RESET_VALUE('0)
  ) u_line_pos_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_sched.line_start),
      .i_d    (line_pos_nxt),
      .o_q    (line_pos_r)
  );

  // Segment fields of the slot (TMR)
  typedef struct packed {
    logic [SEGMENT_W-1:0] seg;
    logic                 first;
    logic                 odd;
  } slot_seg_t;

  slot_seg_t slot_seg_nxt;
  slot_seg_t slot_seg_r;
  logic      slot_capture;
  logic      slot_go;
  logic      slot_last;
  logic      slot_fresh;
  logic      slot_sel;

  // The sequencer holds the fields of pixel slot q - 2 through schedule
  // slot q only, and the scatter of that pixel slot starts one slot later,
  // so they are taken at the same slot cycle one slot ahead.
  always_comb begin
    slot_capture = i_sched.run && !i_sched.line_start
                   && int'(i_sched.cyc) == START_CYC
                   && int'(i_sched.slot) >= FIRST_Q - START_SLOT
                   && int'(i_sched.slot) <= LAST_Q - START_SLOT;
    slot_seg_nxt = '{seg: i_seg.scat_seg, first: i_seg.scat_first, odd: i_seg.scat_odd};
  end

  ino_tmr_reg #(
      .WIDTH      ($bits(slot_seg_t)),
      .RESET_VALUE('0)
  ) u_slot_seg_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (slot_capture),
      .i_d    (slot_seg_nxt),
      .o_q    (slot_seg_r)
  );

  always_comb begin
    slot_last = int'(i_sched.slot) == LAST_Q;
    slot_go    = i_sched.run && !i_sched.line_start
                 && int'(i_sched.cyc) == START_CYC
                 && int'(i_sched.slot) >= FIRST_Q
                 && int'(i_sched.slot) <= LAST_Q;
    slot_fresh = line_pos_r.block_first && slot_seg_r.first;
    slot_sel = slot_seg_r.odd ? FINAL_SEL : !FINAL_SEL;
  end

  // ==========================================================================
  // Word counter (TMR)
  // ==========================================================================
  // Every field decides where, whether or from which entries a ring word is
  // written, and most are held for a whole slot, so the counter is
  // triplicated and loaded from its next state every cycle.
  typedef struct packed {
    logic                 run;
    logic [SEGMENT_W-1:0] seg;
    logic [RING_AW-1:0]   word;
    logic [ENTRY_AW-1:0]  addr;
    logic [IDX_W-1:0]     row0;
    logic [IDX_W-1:0]     col0;
    logic [IDX_W-1:0]     band;
    logic                 fresh;
    logic                 sel;
    logic                 block_end;
  } counter_t;

  counter_t                           counter_nxt;
  counter_t                           counter_r;

  logic     [STAT_LANES:0][IDX_W-1:0] tri_row;
  logic     [STAT_LANES:0][IDX_W-1:0] tri_col;
  logic                               in_band_words;

  // Entry n places after (row, col) in row order, each found on its own
  // rather than through a chain of single steps. A step of up to four
  // entries ends at most two rows further on, and two only from row 0 or 1.
  function automatic logic [2*IDX_W-1:0] tri_place(
      input logic [IDX_W-1:0] row, input logic [IDX_W-1:0] col, input logic [2:0] n);
    logic [IDX_W-1:0] left;
    logic [      2:0] over;
    left = row - col;
    if ((left[IDX_W-1:2] != '0) || (n <= {1'b0, left[1:0]})) begin
      return {row, col + IDX_W'(n)};
    end
    over = n - {1'b0, left[1:0]} - 3'd1;
    if ((row >= IDX_W'(2)) || (IDX_W'(over) <= row + 1'b1)) begin
      return {row + 1'b1, IDX_W'(over)};
    end
    return {row + IDX_W'(2), IDX_W'(over) - row - IDX_W'(2)};
  endfunction

  assign in_band_words = int'(counter_r.word) >= W_WORDS;

  for (genvar n = 0; n <= STAT_LANES; n++) begin : g_step
    assign {tri_row[n], tri_col[n]} = tri_place(counter_r.row0, counter_r.col0, 3'(n));
  end

  always_comb begin
    counter_nxt = counter_r;
    if (slot_go) begin
      counter_nxt.run       = 1'b1;
      counter_nxt.seg       = slot_seg_r.seg;
      counter_nxt.word      = '0;
      counter_nxt.addr      = REGION_BASE[slot_seg_r.seg][ENTRY_AW-1:0];
      counter_nxt.row0      = '0;
      counter_nxt.col0      = '0;
      counter_nxt.band      = '0;
      counter_nxt.fresh     = slot_fresh;
      counter_nxt.sel       = slot_sel;
      counter_nxt.block_end = line_pos_r.block_last && slot_last;
    end else if (counter_r.run) begin
      counter_nxt.word = counter_r.word + 1'b1;
      counter_nxt.addr = counter_r.addr + 1'b1;
      if (int'(counter_r.word) == RING_WORDS - 1) begin
        counter_nxt.run = 1'b0;
      end
      if (in_band_words) begin
        counter_nxt.band = counter_r.band + IDX_W'(STAT_LANES);
      end else begin
        counter_nxt.row0 = tri_row[STAT_LANES];
        counter_nxt.col0 = tri_col[STAT_LANES];
      end
    end
  end

  ino_tmr_reg #(
      .WIDTH      ($bits(counter_t)),
      .RESET_VALUE('0)
  ) u_counter_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (counter_nxt),
      .o_q    (counter_r)
  );

  // ==========================================================================
  // Entry indices, broadcast to the lanes
  // ==========================================================================
  logic [STAT_LANES-1:0][BAND_IDX_W-1:0] idx_row_r;
  logic [STAT_LANES-1:0][BAND_IDX_W-1:0] idx_col_r;
  logic [STAT_LANES-1:0]                 idx_col_one_r;
  logic [STAT_LANES-1:0]                 idx_en_r;

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < STAT_LANES; n++) begin
      if (in_band_words) begin
        idx_row_r[n]     <= BAND_IDX_W'(counter_r.band + IDX_W'(n));
        idx_col_r[n]     <= '0;
        idx_col_one_r[n] <= 1'b1;
        idx_en_r[n]      <= counter_r.run;
      end else begin
        idx_row_r[n]     <= (int'(tri_row[n]) < DET_BANDS) ? BAND_IDX_W'(tri_row[n]) : '0;
        idx_col_r[n]     <= (int'(tri_row[n]) < DET_BANDS) ? BAND_IDX_W'(tri_col[n]) : '0;
        idx_col_one_r[n] <= 1'b0;
        idx_en_r[n]      <= counter_r.run && int'(tri_row[n]) < DET_BANDS;
      end
    end
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================
  logic [LANES-1:0]                             lane_incl;
  logic [LANES-1:0][STAT_LANES-1:0][PROD_W-1:0] lane_prod;

  for (genvar k = 0; k < LANES; k++) begin : g_lane
    ino_scatter_lane #(
        .DET_BANDS(DET_BANDS)
    ) u_lane (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_d_valid   (i_lane_d_valid[k]),
        .i_pix       (i_lane_pix[k]),
        .i_x         (i_lane_x[k]),
        .i_incl_valid(i_incl_valid[k]),
        .i_incl      (i_incl[k]),
        .i_load      (slot_go),
        .i_row       (idx_row_r),
        .i_col       (idx_col_r),
        .i_col_one   (idx_col_one_r),
        .i_entry_en  (idx_en_r),
        .o_incl      (lane_incl[k]),
        .o_prod      (lane_prod[k])
    );
  end

  // ==========================================================================
  // Lane sum, carry-save
  // ==========================================================================
  // The products of all lanes are compressed into a save and a carry row,
  // which the read-modify-write adds to the ring word.
  logic [STAT_LANES-1:0][SUM_W-1:0] lane_save_r;
  logic [STAT_LANES-1:0][SUM_W-1:0] lane_carry_r;

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < STAT_LANES; n++) begin
      logic [SUM_W-1:0] save;
      logic [SUM_W-1:0] carry;
      save  = SUM_W'(lane_prod[0][n]);
      carry = '0;
      for (int k = 1; k < LANES; k++) begin
        logic [SUM_W-1:0] row;
        row = SUM_W'(lane_prod[k][n]);
        {save, carry} = {
          save ^ carry ^ row, SUM_W'(((save & carry) | (save & row) | (carry & row)) << 1)
        };
      end
      lane_save_r[n]  <= save;
      lane_carry_r[n] <= carry;
    end
  end

  // ==========================================================================
  // Block count (TMR)
  // ==========================================================================
  // Triplicated, because an upset would leave the block's count out of step
  // with its sums in every run that reads the block.
  logic [LANE_CNT_W-1:0]              slot_count;
  logic                               count_load;
  logic [  SEGMENTS-1:0][COUNT_W-1:0] count_nxt;
  logic [  SEGMENTS-1:0][COUNT_W-1:0] count_r;

  always_comb begin
    slot_count = '0;
    for (int k = 0; k < LANES; k++) begin
      slot_count = slot_count + LANE_CNT_W'(lane_incl[k]);
    end
  end

  // The first slot of a block clears every count, so the segments that the
  // global mode leaves idle report 0.
  always_comb begin
    count_load = counter_r.run && counter_r.word == '0;
    count_nxt  = count_r;
    for (int g = 0; g < SEGMENTS; g++) begin
      if (counter_r.seg == SEGMENT_W'(g)) begin
        count_nxt[g] = (counter_r.fresh ? '0 : count_r[g]) + COUNT_W'(slot_count);
      end else if (counter_r.fresh && counter_r.seg == '0) begin
        count_nxt[g] = '0;
      end
    end
  end

  ino_tmr_reg #(
      .WIDTH      (SEGMENTS * COUNT_W),
      .RESET_VALUE('0)
  ) u_count_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (count_load),
      .i_d    (count_nxt),
      .o_q    (count_r)
  );

  // ==========================================================================
  // Read-modify-write pipeline
  // ==========================================================================
  typedef struct packed {
    logic                 valid;
    logic                 fresh;
    logic                 sel;
    logic                 block_end;
    logic [SEGMENT_W-1:0] seg;
    logic [ENTRY_AW-1:0]  addr;
  } word_ctl_t;

  word_ctl_t                 ctl_head;
  word_ctl_t [WRITE_DELAY:1] ctl_r;

  always_comb begin
    ctl_head.valid     = counter_r.run;
    ctl_head.fresh     = counter_r.fresh;
    ctl_head.sel       = counter_r.sel;
    ctl_head.block_end = counter_r.block_end && int'(counter_r.word) == RING_WORDS - 1;
    ctl_head.seg       = counter_r.seg;
    ctl_head.addr      = counter_r.addr;
  end

  // Triplicated, because an upset would send a read or a write to another
  // word or entry, and the ring takes the ports straight from the votes.
  ino_tmr_reg #(
      .WIDTH      (WRITE_DELAY * $bits(word_ctl_t)),
      .RESET_VALUE('0)
  ) u_ctl_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    ({ctl_r[WRITE_DELAY-1:1], ctl_head}),
      .o_q    (ctl_r)
  );

  // The first slot of a block adds to zero, so the read data is cleared as
  // it arrives. The select is held in copies, each for a slice of the word,
  // so no register drives the whole word. They are kept, because synthesis
  // would otherwise merge them.
  localparam int FRESH_SLICE_W = (STAT_LANES * STAT_W + FRESH_COPIES - 1) / FRESH_COPIES;

  (* keep *)
  logic [FRESH_COPIES-1:0]             fresh_r;

  // Read data and the two halves of the sum
  logic [  STAT_LANES-1:0][STAT_W-1:0] rdata_r;
  logic [  STAT_LANES-1:0][ LOW_W-1:0] low_r;
  logic [  STAT_LANES-1:0]             low_carry_r;
  logic [  STAT_LANES-1:0][HIGH_W-1:0] high_save_r;
  logic [  STAT_LANES-1:0][HIGH_W-1:0] high_carry_r;
  logic [  STAT_LANES-1:0][STAT_W-1:0] wdata_r;

  always_ff @(posedge i_clk) begin
    fresh_r <= {FRESH_COPIES{ctl_r[ADD_DELAY-2].fresh}};
    for (int i = 0; i < STAT_LANES * STAT_W; i++) begin
      rdata_r[i/STAT_W][i%STAT_W] <= i_scat_rdata[i] && !fresh_r[i/FRESH_SLICE_W];
    end
  end

  // Ring word plus lane sum, one carry-save level, then the low half and the
  // high half in stages of their own
  always_ff @(posedge i_clk) begin
    for (int n = 0; n < STAT_LANES; n++) begin
      logic [STAT_W-1:0] save;
      logic [STAT_W-1:0] carry;
      save = rdata_r[n] ^ STAT_W'(lane_save_r[n]) ^ STAT_W'(lane_carry_r[n]);
      carry = STAT_W'(((rdata_r[n] & STAT_W'(lane_save_r[n]))
                     | (rdata_r[n] & STAT_W'(lane_carry_r[n]))
                     | (STAT_W'(lane_save_r[n]) & STAT_W'(lane_carry_r[n]))) << 1);
      {low_carry_r[n], low_r[n]} <= {1'b0, save[LOW_W-1:0]} + {1'b0, carry[LOW_W-1:0]};
      high_save_r[n] <= save[STAT_W-1:LOW_W];
      high_carry_r[n] <= carry[STAT_W-1:LOW_W];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < STAT_LANES; n++) begin
      wdata_r[n] <= {high_save_r[n] + high_carry_r[n] + HIGH_W'(low_carry_r[n]), low_r[n]};
    end
  end

  assign o_scat_rd      = ctl_r[READ_DELAY].valid && !ctl_r[READ_DELAY].fresh;
  assign o_scat_rd_sel  = ~ctl_r[READ_DELAY].sel;
  assign o_scat_rd_addr = ctl_r[READ_DELAY].addr;
  assign o_scat_rd_seg  = ctl_r[READ_DELAY].seg;
  assign o_scat_wr      = ctl_r[WRITE_DELAY].valid;
  assign o_scat_wr_sel  = ctl_r[WRITE_DELAY].sel;
  assign o_scat_wr_addr = ctl_r[WRITE_DELAY].addr;
  assign o_scat_wr_data = wdata_r;

  // ==========================================================================
  // Block end
  // ==========================================================================
  typedef struct packed {
    logic done;
    logic sel;
  } block_end_t;

  block_end_t block_end_nxt;
  block_end_t block_end_r;

  assign block_end_nxt = '{
          done: ctl_r[WRITE_DELAY].valid && ctl_r[WRITE_DELAY].block_end,
          sel: ctl_r[WRITE_DELAY].sel
      };

  ino_tmr_reg #(
      .WIDTH      ($bits(block_end_t)),
      .RESET_VALUE('0)
  ) u_block_end_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (block_end_nxt),
      .o_q    (block_end_r)
  );

  assign o_block_done = block_end_r.done;
  assign o_block_sel  = block_end_r.sel;

  for (genvar g = 0; g < MAX_SEGMENTS; g++) begin : g_count_out
    if (g < SEGMENTS) begin : g_used
      assign o_block_count[g] = count_r[g];
    end else begin : g_idle
      assign o_block_count[g] = '0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (SC < RING_WORDS + SCAT_RMW_LAT) begin : g_slot_too_short
    $error(
        "slot of %0d cycles is shorter than %0d ring words plus the RMW latency", SC, RING_WORDS
    );
  end

  if (WRITE_DELAY - READ_DELAY != SCAT_RMW_LAT - 1) begin : g_rmw_mismatch
    $error("scatter read-to-write distance differs from SCAT_RMW_LAT - 1");
  end

  if (START_SLOT != 1) begin : g_start_slot
    $error("scatter start %0d is not in the schedule slot after its segment fields", SCAT_OFFSET);
  end

  if (SEGMENTS < 1 || SEGMENTS > MAX_SEGMENTS) begin : g_segments
    $error("SEGMENTS %0d outside 1 to %0d", SEGMENTS, MAX_SEGMENTS);
  end

`ifndef SYNTHESIS
  // Region of the read and write stages
  logic                a_rd_first;
  logic                a_wr_first;
  logic                a_wr_end;
  logic                a_tail_busy;
  logic [  ENTRY_AW:0] a_wr_offset;
  logic [ENTRY_AW-1:0] a_rd_base;
  logic [ENTRY_AW-1:0] a_wr_base;

  always_comb begin
    a_rd_base   = REGION_BASE[ctl_r[READ_DELAY].seg][ENTRY_AW-1:0];
    a_wr_base   = REGION_BASE[ctl_r[WRITE_DELAY].seg][ENTRY_AW-1:0];
    a_rd_first  = ctl_r[READ_DELAY].addr == a_rd_base;
    a_wr_first  = o_scat_wr_addr == a_wr_base;
    a_wr_offset = {1'b0, o_scat_wr_addr} - {1'b0, a_wr_base};
    a_wr_end    = int'(a_wr_offset) == RING_WORDS - 1;
    a_tail_busy = 1'b0;
    for (int k = READ_DELAY + 1; k <= WRITE_DELAY; k++) begin
      a_tail_busy = a_tail_busy || ctl_r[k].valid;
    end
  end

  a_pair_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_scat_rd && o_scat_wr && (o_scat_rd_sel == o_scat_wr_sel)))
  else $error("scatter reads and writes one entry in one cycle");

  a_slot_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_go |-> !counter_r.run);

  // A slot writes every word of its region once, in order, into one entry
  logic                 a_wr_prev_r;
  logic                 a_wr_sel_prev_r;
  logic [SEGMENT_W-1:0] a_wr_seg_prev_r;
  logic [ ENTRY_AW-1:0] a_wr_addr_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_wr_prev_r      <= 1'b0;
      a_wr_sel_prev_r  <= 1'b0;
      a_wr_seg_prev_r  <= '0;
      a_wr_addr_prev_r <= '0;
    end else begin
      a_wr_prev_r      <= o_scat_wr;
      a_wr_sel_prev_r  <= o_scat_wr_sel;
      a_wr_seg_prev_r  <= ctl_r[WRITE_DELAY].seg;
      a_wr_addr_prev_r <= o_scat_wr_addr;
    end
  end

  a_write_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_scat_wr && !a_wr_first) |-> (a_wr_prev_r && o_scat_wr_sel == a_wr_sel_prev_r
                                    && ctl_r[WRITE_DELAY].seg == a_wr_seg_prev_r
                                    && o_scat_wr_addr == a_wr_addr_prev_r + 1'b1))
  else $error("scatter write out of order");

  a_write_run_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_scat_wr && !a_wr_end |=> o_scat_wr)
  else $error("scatter write run cut short");

  a_write_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_scat_wr |-> (int'(ctl_r[WRITE_DELAY].seg) < SEGMENTS && int'(a_wr_offset) < RING_WORDS))
  else $error("scatter write outside the regions of the build");

  a_fresh_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_scat_rd && a_rd_first) |-> !ctl_r[READ_DELAY].fresh);

  // The last write of a slot comes before the first read of the next one
  a_writes_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ctl_r[READ_DELAY].valid && a_rd_first) |-> !a_tail_busy)
  else $error("scatter writes of one slot run into the next slot");

  // Segment fields from the sequencer
  a_seg_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_capture |-> (int'(i_seg.scat_seg) < SEGMENTS && (i_seg.segmented || i_seg.scat_seg == '0)))
  else $error("scatter segment %0d outside the active segments", i_seg.scat_seg);

  a_seg_end_odd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (slot_capture && line_pos_r.block_last && i_seg.scat_last) |-> i_seg.scat_odd)
  else $error("last slot of a segment in its block with an even slot count left");

  // Chains: each slot reads the entry that its segment wrote last, and
  // every segment's last slot of the block writes the final entry
  logic                    a_seg_last_r;
  logic [MAX_SEGMENTS-1:0] a_chain_valid_r;
  logic [MAX_SEGMENTS-1:0] a_chain_sel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_seg_last_r    <= 1'b0;
      a_chain_valid_r <= '0;
      a_chain_sel_r   <= '0;
    end else begin
      if (slot_capture) begin
        a_seg_last_r <= i_seg.scat_last;
      end
      if (slot_go) begin
        a_chain_valid_r[slot_seg_r.seg] <= 1'b1;
        a_chain_sel_r[slot_seg_r.seg]   <= slot_sel;
      end
    end
  end

  a_chain_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (slot_go && !slot_fresh && a_chain_valid_r[slot_seg_r.seg])
    |-> (slot_sel != a_chain_sel_r[slot_seg_r.seg]))
  else $error("segment %0d reads an entry its chain did not write last", slot_seg_r.seg);

  a_chain_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && slot_go && line_pos_r.block_last && a_seg_last_r |=> counter_r.sel == FINAL_SEL)
  else $error("segment chain ends in the other entry of the pair");

  a_block_sel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_block_done |-> o_block_sel == FINAL_SEL);

  c_chain_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_go && line_pos_r.block_last && a_seg_last_r && slot_seg_r.seg != '0);
`endif

endmodule
