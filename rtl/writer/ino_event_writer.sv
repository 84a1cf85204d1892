// ============================================================================
// ino_event_writer.sv : record FIFO and AXI4 memory ring master
// ============================================================================

module ino_event_writer
  import ino_pkg::*;
#(
    parameter  int FIFO_WORDS = 256,
    localparam int STRB_W     = AXI_DATA_W / 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Record tap
    input logic             i_rec_valid,
    input logic [REC_W-1:0] i_rec_data,

    // Memory ring
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXI_ADDR_W-1:0] i_ring_base,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [          31:0] i_ring_size,
    input  logic [          31:0] i_ring_tail,
    output logic [          31:0] o_ring_head,
    input  logic                  i_clear_err,

    // AXI4 write master
    output logic [  AXI_ID_W-1:0] o_m_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_m_axi_awaddr,
    output logic [           7:0] o_m_axi_awlen,
    output logic [           2:0] o_m_axi_awsize,
    output logic [           1:0] o_m_axi_awburst,
    output logic                  o_m_axi_awlock,
    output logic [           3:0] o_m_axi_awcache,
    output logic [           2:0] o_m_axi_awprot,
    output logic                  o_m_axi_awvalid,
    input  logic                  i_m_axi_awready,
    output logic [AXI_DATA_W-1:0] o_m_axi_wdata,
    output logic [    STRB_W-1:0] o_m_axi_wstrb,
    output logic                  o_m_axi_wlast,
    output logic                  o_m_axi_wvalid,
    input  logic                  i_m_axi_wready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  AXI_ID_W-1:0] i_m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [           1:0] i_m_axi_bresp,
    input  logic                  i_m_axi_bvalid,
    output logic                  o_m_axi_bready,

    // Counts and status
    output logic            o_drop_full,
    output logic            o_drop_uncorr,
    output logic            o_rec_written,
    output logic      [7:0] o_dropped_since,
    input  logic            i_sum_taken,
    output logic            o_err,
    output logic            o_wait,
    output edac_evt_t [1:0] o_evt
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int REC_BYTES_L = 4;  // log2 of 16-byte records
  localparam int PAGE_RECS = 4096 / (REC_W / 8);
  localparam int PAGE_W = $clog2(PAGE_RECS);
  localparam int MAX_BURST = 16;
  localparam int LEN_W = $clog2(MAX_BURST) + 1;
  localparam int MAX_FLIGHT = 4;
  localparam int FLIGHT_SLOT_W = $clog2(MAX_FLIGHT);
  localparam int INDEX_W = FLIGHT_SLOT_W + 1;
  localparam int PTR_W = 32;
  localparam int AVAIL_W = $clog2(2 * FIFO_WORDS + 8) + 1;
  localparam int WRITTEN_W = 8;
  localparam int DROPPED_MAX = 255;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_16B = 3'd4;
  localparam logic [3:0] CACHE_MODIF = 4'b0011;

  localparam int HALF_W = PTR_W / 2;
  localparam int ADDR_LOW_W = (AXI_ADDR_W - REC_BYTES_L) / 2;
  localparam int ADDR_TOP_W = AXI_ADDR_W - REC_BYTES_L - ADDR_LOW_W;

  typedef enum logic [2:0] {
    SIZE_SAMPLE,
    SIZE_HIGH,
    SIZE_FREE,
    SIZE_LEN,
    SIZE_ISSUE
  } size_state_e;

  // Sizing pass state and the ring wait flag
  typedef struct packed {
    size_state_e state;
    logic        wait_space;
  } size_ctl_t;

  localparam size_ctl_t SIZE_CTL_RESET = '{state: SIZE_SAMPLE, wait_space: 1'b0};

  // Sizing stage 1: low halves and the high operands
  typedef struct packed {
    logic [HALF_W-1:0]     raw_low;
    logic                  raw_cin;
    logic [HALF_W-1:0]     wrap_low;
    logic                  wrap_cin;
    logic [HALF_W-1:0]     wrap_save;
    logic [HALF_W-1:0]     wrap_carry;
    logic [HALF_W-1:0]     end_low;
    logic                  end_cin;
    logic                  over_cin;
    logic [HALF_W-1:0]     tail_high;
    logic [HALF_W-1:0]     ptr_high;
    logic [ADDR_LOW_W-1:0] addr_low;
    logic                  addr_cin;
    logic [ADDR_TOP_W-1:0] base_top;
    logic [ADDR_TOP_W-1:0] offset_top;
  } sample_t;

  // Sizing stage 2: free space, room to the ring end, burst address
  typedef struct packed {
    logic [PTR_W:0]        free_raw;
    logic [PTR_W-1:0]      free_wrap;
    logic [PTR_W:0]        to_end;
    logic                  tail_over;
    logic [AXI_ADDR_W-1:0] addr;
  } span_t;

  // ==========================================================================
  // Declarations
  // ==========================================================================
  // Every flop that holds control state from one cycle to the next is
  // triplicated and refreshed every cycle, so an upset cannot change whether,
  // where, how long or in which order a burst is written, or move HEAD or the
  // issue pointer. The record register's data and the uncorrectable drop
  // pulse stay plain.
  logic                            rec_valid_r;
  logic        [        REC_W-1:0] rec_data_r;

  logic                            push_drop;
  logic                            push_kept;
  logic                            pop;
  logic                            pop_valid;
  logic        [        REC_W-1:0] pop_data;
  logic                            pop_bad;

  size_ctl_t                       ctl_r;
  size_ctl_t                       ctl_nxt;
  size_state_e                     state_nxt;
  logic                            wait_nxt;
  logic        [        PTR_W-1:0] size_r;
  sample_t                         sample_r;
  sample_t                         sample_nxt;
  span_t                           span_r;
  span_t                           span_nxt;
  logic        [        LEN_W-1:0] free_len_r;
  logic        [        LEN_W-1:0] free_len_nxt;
  logic        [        LEN_W-1:0] end_len_r;
  logic        [        LEN_W-1:0] end_len_nxt;
  logic                            end_near_r;
  logic                            end_near_nxt;
  logic        [        LEN_W-1:0] page_len_r;
  logic        [        LEN_W-1:0] page_len_nxt;
  logic        [        LEN_W-1:0] len_r;
  logic                            wrap_r;
  logic                            wrap_nxt;

  logic        [         HALF_W:0] over_low;
  logic        [         HALF_W:0] over_high;
  logic        [        PTR_W-1:0] wrap_save;
  logic        [        PTR_W-1:0] wrap_carry;
  logic        [        PTR_W-1:0] free_full;
  logic        [         PAGE_W:0] page_room;
  logic        [        LEN_W-1:0] avail_len;
  logic        [        LEN_W-1:0] len_sel;
  logic                            issue_go;
  logic                            aw_fire;

  logic                            ring_idle;
  logic        [        PTR_W-1:0] issue_ptr_r;
  logic        [        PTR_W-1:0] issue_ptr_nxt;
  logic        [        PTR_W-1:0] head_r;
  logic        [      AVAIL_W-1:0] avail_r;
  logic        [      AVAIL_W-1:0] avail_nxt;

  logic        [        LEN_W-1:0] burst_len_r   [MAX_FLIGHT];
  logic        [        PTR_W-1:0] burst_end_r   [MAX_FLIGHT];
  logic        [        LEN_W-1:0] burst_good_r  [MAX_FLIGHT];
  logic        [      INDEX_W-1:0] aw_index_r;
  logic        [      INDEX_W-1:0] w_index_r;
  logic        [      INDEX_W-1:0] b_index_r;
  logic        [FLIGHT_SLOT_W-1:0] aw_slot;
  logic        [FLIGHT_SLOT_W-1:0] w_slot;
  logic        [FLIGHT_SLOT_W-1:0] b_slot;
  logic        [      INDEX_W-1:0] in_flight;
  logic        [        LEN_W-1:0] beat_r;
  logic        [        LEN_W-1:0] beat_nxt;
  logic        [        LEN_W-1:0] good_r;
  logic        [        LEN_W-1:0] good_nxt;
  logic        [        LEN_W-1:0] good_sum;
  logic                            w_pending;
  logic                            w_last;
  logic                            w_done;
  logic                            bready_r;
  logic                            b_fire;
  logic                            b_okay;
  logic                            b_error;

  logic                            err_r;
  logic                            drop_uncorr_r;
  logic        [    WRITTEN_W-1:0] written_r;
  logic        [    WRITTEN_W-1:0] written_nxt;
  logic        [              7:0] dropped_r;
  logic        [              7:0] dropped_nxt;
  logic        [              9:0] dropped_sum;

  // ==========================================================================
  // Record input and FIFO
  // ==========================================================================
  ino_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_rec_valid_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (i_rec_valid),
      .o_q    (rec_valid_r)
  );

  always_ff @(posedge i_clk) begin
    if (i_rec_valid) begin
      rec_data_r <= i_rec_data;
    end
  end

  ino_event_fifo #(
      .FIFO_WORDS(FIFO_WORDS)
  ) u_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (rec_valid_r),
      .i_push_data(rec_data_r),
      .o_push_drop(push_drop),
      .i_pop      (pop),
      .o_pop_valid(pop_valid),
      .o_pop_data (pop_data),
      .o_pop_bad  (pop_bad),
      .o_evt      (o_evt)
  );

  // ==========================================================================
  // Burst sizing
  // ==========================================================================
  // Each pass samples TAIL, RING_SIZE and RING_BASE once in SIZE_SAMPLE, so a
  // TAIL written during a pass is used by the next pass. Every sum is formed
  // a half word at a time, the low halves in SIZE_SAMPLE and the high halves
  // in SIZE_HIGH, so no stage holds a carry chain of a whole word. A pass
  // acts once on each stage register, so every stage is triplicated.
  function automatic logic [LEN_W-1:0] clip_len(input logic [PTR_W-1:0] value);
    return (value >= PTR_W'(MAX_BURST)) ? LEN_W'(MAX_BURST) : LEN_W'(value);
  endfunction

  function automatic logic [LEN_W-1:0] min_len(input logic [LEN_W-1:0] a,
                                               input logic [LEN_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  assign in_flight = aw_index_r - b_index_r;
  assign aw_fire   = o_m_axi_awvalid & i_m_axi_awready;

  assign free_full = span_r.free_raw[PTR_W] ? span_r.free_wrap : span_r.free_raw[PTR_W-1:0];
  assign page_room = (PAGE_W + 1)'(PAGE_RECS) - (PAGE_W + 1)'(span_r.addr[REC_BYTES_L+:PAGE_W]);
  assign avail_len = clip_len(PTR_W'(avail_r));
  assign len_sel   = min_len(min_len(free_len_r, end_len_r), min_len(page_len_r, avail_len));
  assign issue_go  = (len_sel != '0) & (in_flight < INDEX_W'(MAX_FLIGHT)) & ~err_r & (size_r != '0);

  // TAIL + RING_SIZE - ptr - 1 as a save and a carry row, and the halves of
  // TAIL - RING_SIZE for the range check
  always_comb begin
    wrap_save = i_ring_tail ^ i_ring_size ^ ~issue_ptr_r;
    wrap_carry = ((i_ring_tail & i_ring_size) | (i_ring_tail & ~issue_ptr_r)
                  | (i_ring_size & ~issue_ptr_r)) << 1;
    over_low = {1'b0, i_ring_tail[HALF_W-1:0]} + {1'b0, ~i_ring_size[HALF_W-1:0]} + (HALF_W + 1)'(1);
    over_high = {1'b0, sample_r.tail_high} + {1'b0, ~size_r[PTR_W-1:HALF_W]}
                + (HALF_W + 1)'(sample_r.over_cin);
  end

  // Low halves of TAIL - ptr - 1, TAIL + RING_SIZE - ptr - 1, RING_SIZE - ptr
  // and the burst address
  always_comb begin
    {sample_nxt.raw_cin, sample_nxt.raw_low} = {1'b0, i_ring_tail[HALF_W-1:0]}
                                               + {1'b0, ~issue_ptr_r[HALF_W-1:0]};
    {sample_nxt.wrap_cin, sample_nxt.wrap_low} = {1'b0, wrap_save[HALF_W-1:0]}
                                                 + {1'b0, wrap_carry[HALF_W-1:0]};
    {sample_nxt.end_cin, sample_nxt.end_low} = {1'b0, i_ring_size[HALF_W-1:0]}
                                               + {1'b0, ~issue_ptr_r[HALF_W-1:0]} + (HALF_W + 1)'(1);
    {sample_nxt.addr_cin, sample_nxt.addr_low} = {1'b0, i_ring_base[REC_BYTES_L+:ADDR_LOW_W]}
                                                 + {1'b0, issue_ptr_r[ADDR_LOW_W-1:0]};
    sample_nxt.over_cin = over_low[HALF_W];
    sample_nxt.wrap_save = wrap_save[PTR_W-1:HALF_W];
    sample_nxt.wrap_carry = wrap_carry[PTR_W-1:HALF_W];
    sample_nxt.tail_high = i_ring_tail[PTR_W-1:HALF_W];
    sample_nxt.ptr_high = issue_ptr_r[PTR_W-1:HALF_W];
    sample_nxt.base_top = i_ring_base[AXI_ADDR_W-1-:ADDR_TOP_W];
    sample_nxt.offset_top = issue_ptr_r[ADDR_LOW_W+:ADDR_TOP_W];
  end

  // High halves
  always_comb begin
    span_nxt.free_raw = {
      {1'b0, sample_r.tail_high} + {1'b1, ~sample_r.ptr_high} + (HALF_W + 1)'(sample_r.raw_cin),
      sample_r.raw_low
    };
    span_nxt.free_wrap = {
      sample_r.wrap_save + sample_r.wrap_carry + HALF_W'(sample_r.wrap_cin), sample_r.wrap_low
    };
    span_nxt.to_end = {
      {1'b0, size_r[PTR_W-1:HALF_W]} + {1'b1, ~sample_r.ptr_high} + (HALF_W + 1)'(sample_r.end_cin),
      sample_r.end_low
    };
    span_nxt.tail_over = over_high[HALF_W];
    span_nxt.addr = {
      sample_r.base_top + sample_r.offset_top + ADDR_TOP_W'(sample_r.addr_cin),
      sample_r.addr_low,
      {REC_BYTES_L{1'b0}}
    };
  end

  // Length limits. An out-of-range TAIL or issue pointer leaves no free space.
  always_comb begin
    free_len_nxt = (span_r.tail_over || span_r.to_end[PTR_W] || span_r.to_end == '0)
                   ? '0 : clip_len(free_full);
    end_len_nxt = span_r.to_end[PTR_W] ? '0 : clip_len(span_r.to_end[PTR_W-1:0]);
    end_near_nxt = (span_r.to_end <= (PTR_W + 1)'(MAX_BURST));
    page_len_nxt = clip_len(PTR_W'(page_room));
  end

  assign wrap_nxt = end_near_r & (len_sel == end_len_r);

  always_comb begin
    state_nxt = ctl_r.state;
    unique case (ctl_r.state)
      SIZE_SAMPLE: state_nxt = SIZE_HIGH;
      SIZE_HIGH:   state_nxt = SIZE_FREE;
      SIZE_FREE:   state_nxt = SIZE_LEN;
      SIZE_LEN:    state_nxt = issue_go ? SIZE_ISSUE : SIZE_SAMPLE;
      SIZE_ISSUE:  state_nxt = i_m_axi_awready ? SIZE_SAMPLE : SIZE_ISSUE;
      default:     state_nxt = SIZE_SAMPLE;
    endcase
  end

  assign wait_nxt = (ctl_r.state == SIZE_LEN) ? (size_r != '0) & (free_len_r == '0)
                                               : ctl_r.wait_space;
  assign ctl_nxt = '{state: state_nxt, wait_space: wait_nxt};

  // ==========================================================================
  // Sizing registers (TMR)
  // ==========================================================================
  ino_tmr_reg #(
      .WIDTH      ($bits(size_ctl_t)),
      .RESET_VALUE(SIZE_CTL_RESET)
  ) u_ctl_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (ctl_nxt),
      .o_q    (ctl_r)
  );

  ino_tmr_reg #(
      .WIDTH      (PTR_W),
      .RESET_VALUE('0)
  ) u_size_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (ctl_r.state == SIZE_SAMPLE),
      .i_d    (i_ring_size),
      .o_q    (size_r)
  );

  // Stage 1 is loaded in every cycle and read only in SIZE_HIGH. Without the
  // hold select, the slowest sum of the pass keeps its margin.
  ino_tmr_reg #(
      .WIDTH      ($bits(sample_t)),
      .RESET_VALUE('0)
  ) u_sample_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (sample_nxt),
      .o_q    (sample_r)
  );

  ino_tmr_reg #(
      .WIDTH      ($bits(span_t)),
      .RESET_VALUE('0)
  ) u_span_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (ctl_r.state == SIZE_HIGH),
      .i_d    (span_nxt),
      .o_q    (span_r)
  );

  ino_tmr_reg #(
      .WIDTH      (3 * LEN_W + 1),
      .RESET_VALUE('0)
  ) u_limit_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (ctl_r.state == SIZE_FREE),
      .i_d    ({free_len_nxt, end_len_nxt, end_near_nxt, page_len_nxt}),
      .o_q    ({free_len_r, end_len_r, end_near_r, page_len_r})
  );

  ino_tmr_reg #(
      .WIDTH      (LEN_W + 1),
      .RESET_VALUE('0)
  ) u_len_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (ctl_r.state == SIZE_LEN),
      .i_d    ({len_sel, wrap_nxt}),
      .o_q    ({len_r, wrap_r})
  );

  // ==========================================================================
  // Ring pointers (TMR)
  // ==========================================================================
  // Clearing RING_SIZE parks both pointers at 0 once the last response is in,
  // which is how the host restarts the ring.
  assign ring_idle     = (i_ring_size == '0) && (in_flight == '0);
  assign issue_ptr_nxt = wrap_r ? '0 : issue_ptr_r + PTR_W'(len_r);

  ino_tmr_reg #(
      .WIDTH      (PTR_W),
      .RESET_VALUE('0)
  ) u_issue_ptr_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (aw_fire || (ring_idle && ctl_r.state != SIZE_ISSUE)),
      .i_d    (aw_fire ? issue_ptr_nxt : '0),
      .o_q    (issue_ptr_r)
  );

  ino_tmr_reg #(
      .WIDTH      (PTR_W),
      .RESET_VALUE('0)
  ) u_head_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (b_fire || ring_idle),
      .i_d    (b_fire ? burst_end_r[b_slot] : '0),
      .o_q    (head_r)
  );

  // Records in the FIFO not yet given to a burst
  assign push_kept = rec_valid_r & ~push_drop;
  assign avail_nxt = avail_r + AVAIL_W'(push_kept) - (aw_fire ? AVAIL_W'(len_r) : '0);

  ino_tmr_reg #(
      .WIDTH      (AVAIL_W),
      .RESET_VALUE('0)
  ) u_avail_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (avail_nxt),
      .o_q    (avail_r)
  );

  assign o_ring_head     = head_r;

  // ==========================================================================
  // AW channel
  // ==========================================================================
  assign o_m_axi_awid    = '0;
  assign o_m_axi_awaddr  = span_r.addr;
  assign o_m_axi_awlen   = 8'(len_r - 1'b1);
  assign o_m_axi_awsize  = SIZE_16B;
  assign o_m_axi_awburst = BURST_INCR;
  assign o_m_axi_awlock  = 1'b0;
  assign o_m_axi_awcache = CACHE_MODIF;
  assign o_m_axi_awprot  = '0;
  assign o_m_axi_awvalid = (ctl_r.state == SIZE_ISSUE);

  // ==========================================================================
  // W channel
  // ==========================================================================
  // A record lost to an uncorrectable FIFO word still takes its beat, as an
  // all-zero void record, so an issued burst never waits for new records.
  assign aw_slot         = aw_index_r[FLIGHT_SLOT_W-1:0];
  assign w_slot          = w_index_r[FLIGHT_SLOT_W-1:0];
  assign b_slot          = b_index_r[FLIGHT_SLOT_W-1:0];

  assign w_pending       = (w_index_r != aw_index_r);
  assign o_m_axi_wvalid  = w_pending & pop_valid;
  assign o_m_axi_wdata   = pop_bad ? '0 : pop_data;
  assign o_m_axi_wstrb   = '1;
  assign w_last          = (beat_r == burst_len_r[w_slot] - 1'b1);
  assign o_m_axi_wlast   = w_last;
  assign pop             = o_m_axi_wvalid & i_m_axi_wready;
  assign w_done          = pop & w_last;
  assign good_sum        = good_r + LEN_W'(!pop_bad);
  assign beat_nxt        = w_last ? '0 : beat_r + 1'b1;
  assign good_nxt        = w_last ? '0 : good_sum;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_uncorr_r <= 1'b0;
    end else begin
      drop_uncorr_r <= pop & pop_bad;
    end
  end

  // ==========================================================================
  // Burst indices and beat counts (TMR)
  // ==========================================================================
  ino_tmr_reg #(
      .WIDTH      (INDEX_W),
      .RESET_VALUE('0)
  ) u_aw_index_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (aw_fire),
      .i_d    (aw_index_r + 1'b1),
      .o_q    (aw_index_r)
  );

  ino_tmr_reg #(
      .WIDTH      (INDEX_W),
      .RESET_VALUE('0)
  ) u_w_index_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (w_done),
      .i_d    (w_index_r + 1'b1),
      .o_q    (w_index_r)
  );

  ino_tmr_reg #(
      .WIDTH      (INDEX_W),
      .RESET_VALUE('0)
  ) u_b_index_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (b_fire),
      .i_d    (b_index_r + 1'b1),
      .o_q    (b_index_r)
  );

  ino_tmr_reg #(
      .WIDTH      (2 * LEN_W),
      .RESET_VALUE('0)
  ) u_beat_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (pop),
      .i_d    ({beat_nxt, good_nxt}),
      .o_q    ({beat_r, good_r})
  );

  // ==========================================================================
  // Bursts in flight (TMR)
  // ==========================================================================
  // Length and end pointer of each issued burst, and its good beats once
  // its last beat is out
  for (genvar slot = 0; slot < MAX_FLIGHT; slot++) begin : g_burst
    ino_tmr_reg #(
        .WIDTH      (LEN_W + PTR_W),
        .RESET_VALUE('0)
    ) u_issued_reg (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (aw_fire && (aw_slot == FLIGHT_SLOT_W'(slot))),
        .i_d    ({len_r, issue_ptr_nxt}),
        .o_q    ({burst_len_r[slot], burst_end_r[slot]})
    );

    ino_tmr_reg #(
        .WIDTH      (LEN_W),
        .RESET_VALUE('0)
    ) u_good_reg (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (w_done && (w_slot == FLIGHT_SLOT_W'(slot))),
        .i_d    (good_sum),
        .o_q    (burst_good_r[slot])
    );
  end

  // ==========================================================================
  // B channel
  // ==========================================================================
  // Response ready, low in reset
  ino_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_bready_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (1'b1),
      .o_q    (bready_r)
  );

  // An error response still moves HEAD past its burst, and its records are
  // not counted as written. Later bursts already in flight complete normally.
  assign o_m_axi_bready = bready_r;
  assign b_fire         = i_m_axi_bvalid & bready_r;
  assign b_okay         = (i_m_axi_bresp == RESP_OKAY);
  assign b_error        = b_fire & ~b_okay;

  always_comb begin
    written_nxt = written_r - WRITTEN_W'(written_r != '0);
    if (b_fire && b_okay) begin
      written_nxt = written_nxt + WRITTEN_W'(burst_good_r[b_slot]);
    end
  end

  ino_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_err_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (b_error || i_clear_err),
      .i_d    (b_error),
      .o_q    (err_r)
  );

  ino_tmr_reg #(
      .WIDTH      (WRITTEN_W),
      .RESET_VALUE('0)
  ) u_written_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (written_nxt),
      .o_q    (written_r)
  );

  // ==========================================================================
  // Counts and status
  // ==========================================================================
  assign dropped_sum = (i_sum_taken ? 10'd0 : 10'(dropped_r)) + 10'(push_drop) + 10'(drop_uncorr_r);
  assign dropped_nxt = (dropped_sum > 10'(DROPPED_MAX)) ? 8'(DROPPED_MAX) : dropped_sum[7:0];

  ino_tmr_reg #(
      .WIDTH      (8),
      .RESET_VALUE('0)
  ) u_dropped_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (dropped_nxt),
      .o_q    (dropped_r)
  );

  assign o_drop_full     = push_drop;
  assign o_drop_uncorr   = drop_uncorr_r;
  assign o_rec_written   = (written_r != '0);
  assign o_dropped_since = dropped_r;
  assign o_err           = err_r;
  assign o_wait          = ctl_r.wait_space;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_aw_stable :
  assert property (i_rst_n && o_m_axi_awvalid && !i_m_axi_awready |=> o_m_axi_awvalid && $stable(
      o_m_axi_awaddr
  ) && $stable(
      o_m_axi_awlen
  ));
  a_w_stable :
  assert property (i_rst_n && o_m_axi_wvalid && !i_m_axi_wready |=> o_m_axi_wvalid && $stable(
      o_m_axi_wdata
  ) && $stable(
      o_m_axi_wlast
  ));
  a_flight_limit :
  assert property (in_flight <= INDEX_W'(MAX_FLIGHT));
  a_b_expected :
  assert property (i_m_axi_bvalid |-> in_flight != '0);

  // Checked through the reset, so the default disable is overridden
  a_bready_in_reset :
  assert property (disable iff (1'b0) !$past(i_rst_n) |-> !o_m_axi_bready);

  a_burst_length :
  assert property (aw_fire |-> len_r != '0 && len_r <= LEN_W'(MAX_BURST));
  a_no_page_cross :
  assert property (aw_fire |->
                                     (PAGE_W + 1)'(o_m_axi_awaddr[REC_BYTES_L+:PAGE_W]) + (PAGE_W + 1)'(len_r)
                                     <= (PAGE_W + 1)'(PAGE_RECS));
  a_no_ring_end :
  assert property (aw_fire |-> {1'b0, issue_ptr_r} + (PTR_W + 1)'(len_r) <= {1'b0, size_r});
  a_free_space :
  assert property (aw_fire |-> len_r <= free_len_r);
  a_enough_records :
  assert property (aw_fire |-> PTR_W'(len_r) <= PTR_W'(avail_r));
  a_written_bound :
  assert property (written_r < WRITTEN_W'(255));

  // The voted pointers and indices agree with each other, which an
  // unprotected upset of any one of them would break until reset
  a_issue_follows_burst :
  assert property (in_flight != '0 |-> issue_ptr_r == burst_end_r[aw_slot-1'b1]);
  a_w_behind_aw :
  assert property (INDEX_W'(aw_index_r - w_index_r) <= in_flight);
  a_beat_range :
  assert property (w_pending |-> beat_r < burst_len_r[w_slot]);

  // Every record in the FIFO is either owed to an issued burst or counted
  // as available for the next one
  logic [AVAIL_W+2:0] a_owed;

  always_comb begin
    a_owed = '0;
    for (int slot = 0; slot < MAX_FLIGHT; slot++) begin
      if (INDEX_W'(slot) < INDEX_W'(aw_index_r - w_index_r)) begin
        a_owed += (AVAIL_W + 3)'(burst_len_r[FLIGHT_SLOT_W'(w_index_r + INDEX_W'(slot))]);
      end
    end
    a_owed -= (AVAIL_W + 3)'(beat_r);
  end

  a_records_owned :
  assert property ((AVAIL_W + 3)'(u_fifo.a_records) == (AVAIL_W + 3)'(avail_r) + a_owed);

  // Every push that finds the FIFO full is counted
  a_drop_counted :
  assert property (i_rst_n && push_drop |=> dropped_r == 8'(DROPPED_MAX)
                                  || dropped_r >= ($past(i_sum_taken) ? 8'd1 : $past(dropped_r) + 8'd1));
`endif

endmodule
