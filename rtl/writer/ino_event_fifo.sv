// ============================================================================
// ino_event_fifo.sv : EDAC-protected record FIFO
// ============================================================================

module ino_event_fifo
  import ino_pkg::*;
#(
    parameter  int FIFO_WORDS = 256,
    localparam int RAM_SPLIT  = 2
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_push,
    input  logic      [    REC_W-1:0] i_push_data,
    output logic                      o_push_drop,
    input  logic                      i_pop,
    output logic                      o_pop_valid,
    output logic      [    REC_W-1:0] o_pop_data,
    output logic                      o_pop_bad,
    output edac_evt_t [RAM_SPLIT-1:0] o_evt
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int RAM_W = REC_W * RAM_SPLIT;
  localparam int RAM_AW = $clog2(FIFO_WORDS);
  localparam int COUNT_W = RAM_AW + 1;
  localparam int OUT_RECORDS = 6;
  localparam int OUT_AW = 3;
  localparam int OUT_CNT_W = 3;
  localparam int FLIGHT_W = $clog2(EDAC_RD_LAT + 1);

  // ==========================================================================
  // State
  // ==========================================================================
  // Every flop that decides whether, where or in which order a record moves
  // is triplicated and refreshed every cycle. Record data stays plain.
  logic                   lo_valid_r;
  logic                   lo_valid_nxt;
  logic [      REC_W-1:0] lo_data_r;

  logic [     RAM_AW-1:0] wr_ptr_r;
  logic [     RAM_AW-1:0] rd_ptr_r;
  logic [    COUNT_W-1:0] ram_words_r;
  logic [    COUNT_W-1:0] ram_words_nxt;
  logic [EDAC_RD_LAT-1:0] read_r;
  logic [EDAC_RD_LAT-1:0] read_nxt;
  logic [   FLIGHT_W-1:0] flight;

  logic [      REC_W-1:0] out_data_r    [OUT_RECORDS];
  logic [OUT_RECORDS-1:0] out_bad_r;
  logic [OUT_RECORDS-1:0] out_bad_nxt;
  logic [     OUT_AW-1:0] out_wr_r;
  logic [     OUT_AW-1:0] out_wr_nxt;
  logic [     OUT_AW-1:0] out_rd_r;
  logic [  OUT_CNT_W-1:0] out_count_r;
  logic [  OUT_CNT_W-1:0] out_count_nxt;
  logic                   out_valid_r;

  logic                   pair;
  logic                   ram_full;
  logic                   ram_empty;
  logic                   ram_wr;
  logic                   ram_rd;
  logic                   word_in;
  logic                   bypass;
  logic                   read_room;
  logic                   bypass_room;
  logic [  OUT_CNT_W+1:0] out_committed;

  logic                   ram_rvalid;
  logic [      RAM_W-1:0] ram_rdata;
  logic [  RAM_SPLIT-1:0] ram_rerr;
  logic                   ram_sweep_dbl;

  // ==========================================================================
  // Push side
  // ==========================================================================
  // A record waits in the low staging register for its partner. A lone
  // record leaves through the bypass once every older record has left the RAM.
  // Full and empty are compared on the next count a cycle ahead, because the
  // write request drives the wide data select of the RAM and the count must
  // not wait for it.
  assign pair          = i_push & lo_valid_r;
  assign ram_wr        = pair & ~ram_full;
  assign o_push_drop   = pair & ram_full;

  assign out_committed = (OUT_CNT_W + 2)'(out_count_r) + (OUT_CNT_W + 2)'({flight, 1'b0});
  assign read_room     = (out_committed <= (OUT_CNT_W + 2)'(OUT_RECORDS - RAM_SPLIT));
  assign bypass_room   = (out_count_r < OUT_CNT_W'(OUT_RECORDS));

  assign bypass        = lo_valid_r & ~i_push & ram_empty & (read_r == '0) & bypass_room;
  assign ram_rd        = ~ram_wr & ~ram_empty & read_room;

  always_comb begin
    lo_valid_nxt = lo_valid_r;
    if (i_push && !lo_valid_r) begin
      lo_valid_nxt = 1'b1;
    end else if (ram_wr || bypass) begin
      lo_valid_nxt = 1'b0;
    end
  end

  ino_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_lo_valid_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (lo_valid_nxt),
      .o_q    (lo_valid_r)
  );

  always_ff @(posedge i_clk) begin
    if (i_push && !lo_valid_r) begin
      lo_data_r <= i_push_data;
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================
  ino_edac_ram #(
      .WORDS     (FIFO_WORDS),
      .DATA_W    (RAM_W),
      .MEM       (MEM_FIFO),
      .INST      (0),
      .WRITE_BACK(0),
      .SWEEP     (0),
      .SPLIT     (RAM_SPLIT)
  ) u_edac_ram (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (ram_wr | ram_rd),
      .i_we       (ram_wr),
      .i_addr     (ram_wr ? wr_ptr_r : rd_ptr_r),
      .i_wdata    ({i_push_data, lo_data_r}),
      .i_free     (~(ram_wr | ram_rd)),
      .i_sweep_en (1'b0),
      .i_sweep_last (addr_bits(FIFO_WORDS)'(FIFO_WORDS - 1)),
      .o_rvalid   (ram_rvalid),
      .o_rdata    (ram_rdata),
      .o_rerr     (ram_rerr),
      .o_evt      (o_evt),
      .o_sweep_dbl(ram_sweep_dbl)
  );

  // ==========================================================================
  // RAM pointers and count (TMR)
  // ==========================================================================
  ino_tmr_reg #(
      .WIDTH      (RAM_AW),
      .RESET_VALUE('0)
  ) u_wr_ptr_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (ram_wr),
      .i_d    (wr_ptr_r + 1'b1),
      .o_q    (wr_ptr_r)
  );

  ino_tmr_reg #(
      .WIDTH      (RAM_AW),
      .RESET_VALUE('0)
  ) u_rd_ptr_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (ram_rd),
      .i_d    (rd_ptr_r + 1'b1),
      .o_q    (rd_ptr_r)
  );

  assign ram_words_nxt = ram_words_r + COUNT_W'(ram_wr) - COUNT_W'(ram_rd);

  ino_tmr_reg #(
      .WIDTH      (COUNT_W),
      .RESET_VALUE('0)
  ) u_ram_words_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (ram_words_nxt),
      .o_q    (ram_words_r)
  );

  typedef struct packed {
    logic full;
    logic empty;
  } ram_flags_t;

  localparam ram_flags_t RAM_FLAGS_RESET = '{full: 1'b0, empty: 1'b1};

  ram_flags_t ram_flags_nxt;
  ram_flags_t ram_flags_r;

  assign ram_flags_nxt = '{
          full: ram_words_nxt == COUNT_W'(FIFO_WORDS),
          empty: ram_words_nxt == '0
      };

  ino_tmr_reg #(
      .WIDTH      ($bits(ram_flags_t)),
      .RESET_VALUE(RAM_FLAGS_RESET)
  ) u_ram_flags_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (ram_flags_nxt),
      .o_q    (ram_flags_r)
  );

  assign ram_full  = ram_flags_r.full;
  assign ram_empty = ram_flags_r.empty;

  // ==========================================================================
  // Reads in flight (TMR)
  // ==========================================================================
  // Each read is tracked by its own stage, and the queue takes the word in
  // the cycle its read leaves the last stage. The wrapper's read valid flag
  // is a plain flop, so it is only checked against the stages.
  assign read_nxt  = {read_r[EDAC_RD_LAT-2:0], ram_rd};
  assign word_in   = read_r[EDAC_RD_LAT-1];

  always_comb begin
    flight = '0;
    for (int stage = 0; stage < EDAC_RD_LAT; stage++) begin
      flight += FLIGHT_W'(read_r[stage]);
    end
  end

  ino_tmr_reg #(
      .WIDTH      (EDAC_RD_LAT),
      .RESET_VALUE('0)
  ) u_read_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (read_nxt),
      .o_q    (read_r)
  );

  // ==========================================================================
  // Output queue
  // ==========================================================================
  function automatic logic [OUT_AW-1:0] out_next(input logic [OUT_AW-1:0] index);
    return (index == OUT_AW'(OUT_RECORDS - 1)) ? '0 : index + 1'b1;
  endfunction

  always_comb begin
    out_count_nxt = out_count_r - OUT_CNT_W'(i_pop);
    out_wr_nxt    = out_wr_r;
    out_bad_nxt   = out_bad_r;
    if (word_in) begin
      out_count_nxt                   = out_count_nxt + OUT_CNT_W'(RAM_SPLIT);
      out_wr_nxt                      = out_next(out_next(out_wr_r));
      out_bad_nxt[out_wr_r]           = ram_rerr[0];
      out_bad_nxt[out_next(out_wr_r)] = ram_rerr[1];
    end else if (bypass) begin
      out_count_nxt         = out_count_nxt + 1'b1;
      out_wr_nxt            = out_next(out_wr_r);
      out_bad_nxt[out_wr_r] = 1'b0;
    end
  end

  // Record loads
  // A slot loads a word from the RAM or a lone record late in the cycle, and
  // one load net over a whole record was found to take most of a cycle in
  // static timing. The loads are therefore held in one copy for each slice
  // of LOAD_SLICE_W bits, and synthesis keeps the copies apart, each with
  // gates of its own back to the registers.
  localparam int LOAD_SLICE_W = 16;
  localparam int LOAD_SLICES = REC_W / LOAD_SLICE_W;

  (* dont_touch *) logic [LOAD_SLICES-1:0] load_low[OUT_RECORDS];
  (* dont_touch *) logic [LOAD_SLICES-1:0] load_high[OUT_RECORDS];
  (* dont_touch *) logic [LOAD_SLICES-1:0] load_lone[OUT_RECORDS];

  always_comb begin
    for (int r = 0; r < OUT_RECORDS; r++) begin
      load_low[r]  = {LOAD_SLICES{word_in && (out_wr_r == OUT_AW'(r))}};
      load_high[r] = {LOAD_SLICES{word_in && (out_next(out_wr_r) == OUT_AW'(r))}};
      load_lone[r] = {LOAD_SLICES{!word_in && bypass && (out_wr_r == OUT_AW'(r))}};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < OUT_RECORDS; r++) begin
      for (int s = 0; s < LOAD_SLICES; s++) begin
        if (load_low[r][s]) begin
          out_data_r[r][s*LOAD_SLICE_W+:LOAD_SLICE_W] <= ram_rdata[s*LOAD_SLICE_W+:LOAD_SLICE_W];
        end else if (load_high[r][s]) begin
          out_data_r[r][s*LOAD_SLICE_W+:LOAD_SLICE_W]
              <= ram_rdata[REC_W+s*LOAD_SLICE_W+:LOAD_SLICE_W];
        end else if (load_lone[r][s]) begin
          out_data_r[r][s*LOAD_SLICE_W+:LOAD_SLICE_W] <= lo_data_r[s*LOAD_SLICE_W+:LOAD_SLICE_W];
        end
      end
    end
  end

  // ==========================================================================
  // Output pointers, count and flags (TMR)
  // ==========================================================================
  // The valid flag is the count's zero test taken a cycle ahead, so the vote
  // stands in for the compare on the pop path.
  ino_tmr_reg #(
      .WIDTH      (OUT_AW),
      .RESET_VALUE('0)
  ) u_out_wr_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (out_wr_nxt),
      .o_q    (out_wr_r)
  );

  ino_tmr_reg #(
      .WIDTH      (OUT_AW),
      .RESET_VALUE('0)
  ) u_out_rd_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_pop),
      .i_d    (out_next(out_rd_r)),
      .o_q    (out_rd_r)
  );

  ino_tmr_reg #(
      .WIDTH      (OUT_CNT_W + 1),
      .RESET_VALUE('0)
  ) u_out_count_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    ({out_count_nxt != '0, out_count_nxt}),
      .o_q    ({out_valid_r, out_count_r})
  );

  ino_tmr_reg #(
      .WIDTH      (OUT_RECORDS),
      .RESET_VALUE('0)
  ) u_out_bad_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (out_bad_nxt),
      .o_q    (out_bad_r)
  );

  // ==========================================================================
  // Pop side
  // ==========================================================================
  // Read select over every index, the two past the queue read zero
  logic [REC_W-1:0] out_data_read[1<<OUT_AW];
  logic [(1<<OUT_AW)-1:0] out_bad_read;

  for (genvar r = 0; r < (1 << OUT_AW); r++) begin : g_out_read
    if (r < OUT_RECORDS) begin : g_record
      assign out_data_read[r] = out_data_r[r];
    end else begin : g_pad
      assign out_data_read[r] = '0;
    end
  end

  assign out_bad_read = (1 << OUT_AW)'(out_bad_r);

  assign o_pop_valid  = out_valid_r;
  assign o_pop_data   = out_data_read[out_rd_r];
  assign o_pop_bad    = out_bad_read[out_rd_r];

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert ((FIFO_WORDS & (FIFO_WORDS - 1)) == 0 && FIFO_WORDS >= 2)
    else $error("FIFO_WORDS must be a power of two");
    assert (EDAC_RD_LAT >= 2)
    else $error("the read stages take EDAC_RD_LAT of 2 or more");
  end

  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_ram_no_overflow :
  assert property (ram_wr |-> !ram_full);
  a_ram_no_underflow :
  assert property (ram_rd |-> !ram_empty);
  a_ram_count_range :
  assert property (ram_words_r <= COUNT_W'(FIFO_WORDS));
  a_ram_flags :
  assert property (ram_full == (ram_words_r == COUNT_W'(FIFO_WORDS))
                   && ram_empty == (ram_words_r == '0));
  a_out_no_underflow :
  assert property (i_pop |-> o_pop_valid);
  a_out_no_overflow :
  assert property (out_count_r <= OUT_CNT_W'(OUT_RECORDS));
  a_out_committed :
  assert property (out_committed <= (OUT_CNT_W + 2)'(OUT_RECORDS));
  a_read_latency :
  assert property (i_rst_n && ram_rd |-> ##EDAC_RD_LAT ram_rvalid);
  a_no_bypass_and_read :
  assert property (!(bypass && word_in));
  a_no_sweep :
  assert property (!ram_sweep_dbl);

  // The voted pointers, counts and flags agree with each other, which an
  // unprotected upset of any one of them would break until reset
  a_read_stages :
  assert property (word_in == ram_rvalid);
  a_ram_pointers :
  assert property (wr_ptr_r == rd_ptr_r + RAM_AW'(ram_words_r));
  a_out_pointers :
  assert property (int'(out_wr_r) == (int'(out_rd_r) + int'(out_count_r)) % OUT_RECORDS);
  a_out_valid :
  assert property (o_pop_valid == (out_count_r != '0));

  // Record count and scoreboard
  localparam int RECORDS_W = COUNT_W + 3;

  logic [RECORDS_W-1:0] a_records;
  logic                 a_kept;
  logic [    REC_W-1:0] a_queue   [$];
  logic [    REC_W-1:0] a_head;

  assign a_records = RECORDS_W'(lo_valid_r) + RECORDS_W'(ram_words_r) * RECORDS_W'(RAM_SPLIT)
                     + RECORDS_W'(flight) * RECORDS_W'(RAM_SPLIT) + RECORDS_W'(out_count_r);
  assign a_kept    = i_push && !o_push_drop;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_queue.delete();
    end else begin
      if (i_pop && a_queue.size() != 0) begin
        void'(a_queue.pop_front());
      end
      if (a_kept) begin
        a_queue.push_back(i_push_data);
      end
    end
  end

  always_comb begin
    a_head = (a_queue.size() != 0) ? a_queue[0] : '0;
  end

  // Nothing lost or duplicated, and records leave in push order. A record
  // read with an uncorrectable part carries no data to compare.
  a_record_count :
  assert property (i_rst_n |=> a_records == $past(a_records) + RECORDS_W'($past(a_kept))
                                      - RECORDS_W'($past(i_pop)));
  a_scoreboard_count :
  assert property (a_records == RECORDS_W'(a_queue.size()));
  a_order :
  assert property (i_pop && !o_pop_bad |-> o_pop_data == a_head);

  // A push is dropped only when it finds the RAM and the staging register full
  a_drop_when_full :
  assert property (o_push_drop |-> i_push && a_records >= RECORDS_W'(2 * FIFO_WORDS + 1));

  // A held record is offered within five cycles
  a_offer_bound :
  assert property (i_rst_n && a_records != '0 |-> ##[0:4] o_pop_valid);
`endif

endmodule
