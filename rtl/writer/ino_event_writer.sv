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

  // ==========================================================================
  // Declarations
  // ==========================================================================
  logic                         rec_valid_r;
  logic        [     REC_W-1:0] rec_data_r;

  logic                         push_drop;
  logic                         push_kept;
  logic                         pop;
  logic                         pop_valid;
  logic        [     REC_W-1:0] pop_data;
  logic                         pop_bad;

  size_state_e                  state_r;
  size_state_e                  state_nxt;
  logic        [       PTR_W:0] free_raw_r;
  logic        [     PTR_W-1:0] free_wrap_r;
  logic        [       PTR_W:0] to_end_r;
  logic        [     PTR_W-1:0] size_r;
  logic                         tail_over_r;
  logic        [    HALF_W-1:0] raw_low_r;
  logic                         raw_cin_r;
  logic        [    HALF_W-1:0] wrap_low_r;
  logic                         wrap_cin_r;
  logic        [    HALF_W-1:0] wrap_save_r;
  logic        [    HALF_W-1:0] wrap_carry_r;
  logic        [    HALF_W-1:0] end_low_r;
  logic                         end_cin_r;
  logic                         over_cin_r;
  logic        [    HALF_W-1:0] tail_high_r;
  logic        [    HALF_W-1:0] ptr_high_r;
  logic        [ADDR_LOW_W-1:0] addr_low_r;
  logic                         addr_cin_r;
  logic        [ADDR_TOP_W-1:0] base_top_r;
  logic        [ADDR_TOP_W-1:0] offset_top_r;
  logic        [AXI_ADDR_W-1:0] addr_r;
  logic        [     LEN_W-1:0] free_len_r;
  logic        [     LEN_W-1:0] end_len_r;
  logic                         end_near_r;
  logic        [     LEN_W-1:0] page_len_r;
  logic        [     LEN_W-1:0] len_r;
  logic                         wrap_r;
  logic                         wait_r;

  logic        [      HALF_W:0] over_low;
  logic        [      HALF_W:0] over_high;
  logic        [     PTR_W-1:0] wrap_save;
  logic        [     PTR_W-1:0] wrap_carry;
  logic        [     PTR_W-1:0] free_full;
  logic        [      PAGE_W:0] page_room;
  logic        [     LEN_W-1:0] avail_len;
  logic        [     LEN_W-1:0] len_sel;
  logic                         issue_go;
  logic                         aw_fire;

  logic        [     PTR_W-1:0] issue_ptr_r;
  logic        [     PTR_W-1:0] issue_ptr_nxt;
  logic        [     PTR_W-1:0] head_r;
  logic        [   AVAIL_W-1:0] avail_r;

  logic        [     LEN_W-1:0] burst_len_r   [MAX_FLIGHT];
  logic        [     PTR_W-1:0] burst_end_r   [MAX_FLIGHT];
  logic        [     LEN_W-1:0] burst_good_r  [MAX_FLIGHT];
  logic        [   INDEX_W-1:0] aw_index_r;
  logic        [   INDEX_W-1:0] w_index_r;
  logic        [   INDEX_W-1:0] b_index_r;
  logic        [   INDEX_W-1:0] in_flight;
  logic        [     LEN_W-1:0] beat_r;
  logic        [     LEN_W-1:0] good_r;
  logic        [     LEN_W-1:0] good_sum;
  logic                         w_pending;
  logic                         w_last;
  logic                         b_fire;
  logic                         b_okay;

  logic                         err_r;
  logic                         drop_uncorr_r;
  logic        [ WRITTEN_W-1:0] written_r;
  logic        [ WRITTEN_W-1:0] written_nxt;
  logic        [           7:0] dropped_r;
  logic        [           9:0] dropped_sum;

  // ==========================================================================
  // Record input and FIFO
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= 1'b0;
    end else begin
      rec_valid_r <= i_rec_valid;
    end
  end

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
  // in SIZE_HIGH, so no stage holds a carry chain of a whole word.
  function automatic logic [LEN_W-1:0] clip_len(input logic [PTR_W-1:0] value);
    return (value >= PTR_W'(MAX_BURST)) ? LEN_W'(MAX_BURST) : LEN_W'(value);
  endfunction

  function automatic logic [LEN_W-1:0] min_len(input logic [LEN_W-1:0] a,
                                               input logic [LEN_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  assign in_flight = aw_index_r - b_index_r;
  assign aw_fire   = o_m_axi_awvalid & i_m_axi_awready;

  assign free_full = free_raw_r[PTR_W] ? free_wrap_r : free_raw_r[PTR_W-1:0];
  assign page_room = (PAGE_W + 1)'(PAGE_RECS) - (PAGE_W + 1)'(addr_r[REC_BYTES_L+:PAGE_W]);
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
    over_high = {1'b0, tail_high_r} + {1'b0, ~size_r[PTR_W-1:HALF_W]} + (HALF_W + 1)'(over_cin_r);
  end

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      SIZE_SAMPLE: state_nxt = SIZE_HIGH;
      SIZE_HIGH:   state_nxt = SIZE_FREE;
      SIZE_FREE:   state_nxt = SIZE_LEN;
      SIZE_LEN:    state_nxt = issue_go ? SIZE_ISSUE : SIZE_SAMPLE;
      SIZE_ISSUE:  state_nxt = i_m_axi_awready ? SIZE_SAMPLE : SIZE_ISSUE;
      default:     state_nxt = SIZE_SAMPLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    unique case (state_r)
      SIZE_SAMPLE: begin
        // Low halves of TAIL - ptr - 1, TAIL + RING_SIZE - ptr - 1,
        // RING_SIZE - ptr and the burst address
        {raw_cin_r, raw_low_r} <= {1'b0, i_ring_tail[HALF_W-1:0]} + {1'b0, ~issue_ptr_r[HALF_W-1:0]};
        {wrap_cin_r, wrap_low_r} <= {1'b0, wrap_save[HALF_W-1:0]} + {1'b0, wrap_carry[HALF_W-1:0]};
        {end_cin_r, end_low_r} <= {1'b0, i_ring_size[HALF_W-1:0]} + {1'b0, ~issue_ptr_r[HALF_W-1:0]}
                                  + (HALF_W + 1)'(1);
        {addr_cin_r, addr_low_r} <= {1'b0, i_ring_base[REC_BYTES_L+:ADDR_LOW_W]}
                                  + {1'b0, issue_ptr_r[ADDR_LOW_W-1:0]};
        over_cin_r <= over_low[HALF_W];
        wrap_save_r <= wrap_save[PTR_W-1:HALF_W];
        wrap_carry_r <= wrap_carry[PTR_W-1:HALF_W];
        tail_high_r <= i_ring_tail[PTR_W-1:HALF_W];
        ptr_high_r <= issue_ptr_r[PTR_W-1:HALF_W];
        base_top_r <= i_ring_base[AXI_ADDR_W-1-:ADDR_TOP_W];
        offset_top_r <= issue_ptr_r[ADDR_LOW_W+:ADDR_TOP_W];
        size_r <= i_ring_size;
      end
      SIZE_HIGH: begin
        free_raw_r <= {
          {1'b0, tail_high_r} + {1'b1, ~ptr_high_r} + (HALF_W + 1)'(raw_cin_r), raw_low_r
        };
        free_wrap_r <= {wrap_save_r + wrap_carry_r + HALF_W'(wrap_cin_r), wrap_low_r};
        to_end_r <= {
          {1'b0, size_r[PTR_W-1:HALF_W]} + {1'b1, ~ptr_high_r} + (HALF_W + 1)'(end_cin_r), end_low_r
        };
        tail_over_r <= over_high[HALF_W];
        addr_r <= {
          base_top_r + offset_top_r + ADDR_TOP_W'(addr_cin_r), addr_low_r, {REC_BYTES_L{1'b0}}
        };
      end
      SIZE_FREE: begin
        // An out-of-range TAIL or issue pointer leaves no free space.
        free_len_r <= (tail_over_r || to_end_r[PTR_W] || to_end_r == '0) ? '0 : clip_len(free_full);
        end_len_r <= to_end_r[PTR_W] ? '0 : clip_len(to_end_r[PTR_W-1:0]);
        end_near_r <= (to_end_r <= (PTR_W + 1)'(MAX_BURST));
        page_len_r <= clip_len(PTR_W'(page_room));
      end
      SIZE_LEN: begin
        len_r  <= len_sel;
        wrap_r <= end_near_r & (len_sel == end_len_r);
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SIZE_SAMPLE;
      wait_r  <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (state_r == SIZE_LEN) begin
        wait_r <= (size_r != '0) & (free_len_r == '0);
      end
    end
  end

  // ==========================================================================
  // Ring pointers
  // ==========================================================================
  assign issue_ptr_nxt = wrap_r ? '0 : issue_ptr_r + PTR_W'(len_r);

  // Clearing RING_SIZE parks both pointers at 0 once the last response is in,
  // which is how the host restarts the ring.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_ptr_r <= '0;
      head_r      <= '0;
    end else begin
      if (aw_fire) begin
        issue_ptr_r <= issue_ptr_nxt;
      end else if (i_ring_size == '0 && in_flight == '0 && state_r != SIZE_ISSUE) begin
        issue_ptr_r <= '0;
      end
      if (b_fire) begin
        head_r <= burst_end_r[b_index_r[FLIGHT_SLOT_W-1:0]];
      end else if (i_ring_size == '0 && in_flight == '0) begin
        head_r <= '0;
      end
    end
  end

  // Records in the FIFO not yet given to a burst
  assign push_kept = rec_valid_r & ~push_drop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      avail_r <= '0;
    end else begin
      avail_r <= avail_r + AVAIL_W'(push_kept) - (aw_fire ? AVAIL_W'(len_r) : '0);
    end
  end

  assign o_ring_head     = head_r;

  // ==========================================================================
  // AW channel
  // ==========================================================================
  assign o_m_axi_awid    = '0;
  assign o_m_axi_awaddr  = addr_r;
  assign o_m_axi_awlen   = 8'(len_r - 1'b1);
  assign o_m_axi_awsize  = SIZE_16B;
  assign o_m_axi_awburst = BURST_INCR;
  assign o_m_axi_awlock  = 1'b0;
  assign o_m_axi_awcache = CACHE_MODIF;
  assign o_m_axi_awprot  = '0;
  assign o_m_axi_awvalid = (state_r == SIZE_ISSUE);

  // ==========================================================================
  // W channel
  // ==========================================================================
  // A record lost to an uncorrectable FIFO word still takes its beat, as an
  // all-zero void record, so an issued burst never waits for new records.
  assign w_pending       = (w_index_r != aw_index_r);
  assign o_m_axi_wvalid  = w_pending & pop_valid;
  assign o_m_axi_wdata   = pop_bad ? '0 : pop_data;
  assign o_m_axi_wstrb   = '1;
  assign w_last          = (beat_r == burst_len_r[w_index_r[FLIGHT_SLOT_W-1:0]] - 1'b1);
  assign o_m_axi_wlast   = w_last;
  assign pop             = o_m_axi_wvalid & i_m_axi_wready;
  assign good_sum        = good_r + LEN_W'(!pop_bad);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_index_r    <= '0;
      w_index_r     <= '0;
      beat_r        <= '0;
      good_r        <= '0;
      drop_uncorr_r <= 1'b0;
    end else begin
      drop_uncorr_r <= pop & pop_bad;
      if (aw_fire) begin
        aw_index_r <= aw_index_r + 1'b1;
      end
      if (pop) begin
        if (w_last) begin
          beat_r    <= '0;
          good_r    <= '0;
          w_index_r <= w_index_r + 1'b1;
        end else begin
          beat_r <= beat_r + 1'b1;
          good_r <= good_sum;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_fire) begin
      burst_len_r[aw_index_r[FLIGHT_SLOT_W-1:0]] <= len_r;
      burst_end_r[aw_index_r[FLIGHT_SLOT_W-1:0]] <= issue_ptr_nxt;
    end
    if (pop && w_last) begin
      burst_good_r[w_index_r[FLIGHT_SLOT_W-1:0]] <= good_sum;
    end
  end

  // ==========================================================================
  // B channel
  // ==========================================================================
  // An error response still moves HEAD past its burst, and its records are
  // not counted as written. Later bursts already in flight complete normally.
  assign o_m_axi_bready = 1'b1;
  assign b_fire         = i_m_axi_bvalid;
  assign b_okay         = (i_m_axi_bresp == RESP_OKAY);

  always_comb begin
    written_nxt = written_r - WRITTEN_W'(written_r != '0);
    if (b_fire && b_okay) begin
      written_nxt = written_nxt + WRITTEN_W'(burst_good_r[b_index_r[FLIGHT_SLOT_W-1:0]]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_index_r <= '0;
      err_r     <= 1'b0;
      written_r <= '0;
    end else begin
      written_r <= written_nxt;
      if (b_fire) begin
        b_index_r <= b_index_r + 1'b1;
      end
      if (b_fire && !b_okay) begin
        err_r <= 1'b1;
      end else if (i_clear_err) begin
        err_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Counts and status
  // ==========================================================================
  assign dropped_sum = (i_sum_taken ? 10'd0 : 10'(dropped_r)) + 10'(push_drop) + 10'(drop_uncorr_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dropped_r <= '0;
    end else begin
      dropped_r <= (dropped_sum > 10'(DROPPED_MAX)) ? 8'(DROPPED_MAX) : dropped_sum[7:0];
    end
  end

  assign o_drop_full     = push_drop;
  assign o_drop_uncorr   = drop_uncorr_r;
  assign o_rec_written   = (written_r != '0);
  assign o_dropped_since = dropped_r;
  assign o_err           = err_r;
  assign o_wait          = wait_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_aw_stable :
  assert property (o_m_axi_awvalid && !i_m_axi_awready |=> o_m_axi_awvalid && $stable(
      o_m_axi_awaddr
  ) && $stable(
      o_m_axi_awlen
  ));
  a_w_stable :
  assert property (o_m_axi_wvalid && !i_m_axi_wready |=> o_m_axi_wvalid && $stable(
      o_m_axi_wdata
  ) && $stable(
      o_m_axi_wlast
  ));
  a_flight_limit :
  assert property (in_flight <= INDEX_W'(MAX_FLIGHT));
  a_b_expected :
  assert property (i_m_axi_bvalid |-> in_flight != '0);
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
  assert property (push_drop |=> dropped_r == 8'(DROPPED_MAX)
                                  || dropped_r >= ($past(i_sum_taken) ? 8'd1 : $past(dropped_r) + 8'd1));
`endif

endmodule
