// ============================================================================
// fifo_formal.sv : proof harness, record FIFO order, loss and overflow
// ============================================================================

module fifo_formal
  import ino_pkg::*;
#(
    parameter  int FIFO_WORDS  = 4,
    parameter  int OFFER       = 0,
    parameter  int DRAIN       = 0,
    parameter  int STALL       = 5,
    parameter  int UPSET       = 0,
    localparam int RAM_AW      = $clog2(FIFO_WORDS),
    localparam int COUNT_W     = RAM_AW + 1,
    localparam int OUT_RECORDS = 6,
    localparam int OUT_AW      = 3,
    localparam int OUT_CNT_W   = 3,
    localparam int COPY_W      = 1 + 2 * RAM_AW + COUNT_W + 2 + EDAC_RD_LAT + 2 * OUT_AW
                                 + OUT_CNT_W + 1 + OUT_RECORDS,
    localparam int FLIP_W      = 3 * COPY_W
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_push,
    input logic              i_pop,
    input logic              i_pick,
    input logic [FLIP_W-1:0] i_flip
);

  localparam int CAPACITY = 2 * FIFO_WORDS + 1 + OUT_RECORDS;
  localparam int OCC_W = $clog2(CAPACITY + 1) + 1;
  localparam int WAIT_W = 8;

  typedef enum logic [1:0] {
    REC_IDLE,
    REC_WAIT,
    REC_DONE,
    REC_DROPPED
  } rec_state_e;

  logic                  push_drop;
  logic                  pop_valid;
  logic      [REC_W-1:0] pop_data;
  logic                  pop_bad;
  logic      [REC_W-1:0] push_data;
  edac_evt_t [      1:0] evt;

  ino_event_fifo #(
      .FIFO_WORDS(FIFO_WORDS)
  ) u_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_push),
      .i_push_data(push_data),
      .o_push_drop(push_drop),
      .i_pop      (i_pop),
      .o_pop_valid(pop_valid),
      .o_pop_data (pop_data),
      .o_pop_bad  (pop_bad),
      .o_evt      (evt)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Reset in the first cycle only. The reader pops only a valid record, and
  // with DRAIN set it pops every valid record at once.
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    assume (i_rst_n == !first_r);
    assume (!i_pop || pop_valid);
    if (DRAIN != 0) begin
      assume (i_pop == pop_valid);
    end
  end

  // ==========================================================================
  // Upset
  // ==========================================================================
  // With UPSET set, the script cuts the D input of every copy of the FIFO's
  // triplicated registers. Each copy takes its register's load, except that
  // in one cycle chosen by the solver one bit of one copy is flipped, and
  // never again after. The flip is laid out copy by copy, each copy with its
  // registers in the order of FIFO_TMR_BITS.
`define FIFO_TMR_BITS(SIGNAL) { \
    u_fifo.u_lo_valid_reg.SIGNAL, u_fifo.u_wr_ptr_reg.SIGNAL, u_fifo.u_rd_ptr_reg.SIGNAL, \
    u_fifo.u_ram_words_reg.SIGNAL, u_fifo.u_ram_flags_reg.SIGNAL, u_fifo.u_read_reg.SIGNAL, \
    u_fifo.u_out_wr_reg.SIGNAL, u_fifo.u_out_rd_reg.SIGNAL, u_fifo.u_out_count_reg.SIGNAL, \
    u_fifo.u_out_bad_reg.SIGNAL}

  logic [COPY_W-1:0] tmr_load;
  logic [COPY_W-1:0] tmr_vote;
  logic [COPY_W-1:0] copy_d       [3];
  logic [COPY_W-1:0] copy_q       [3];
  logic              upset_done_r = 1'b0;
  logic [FLIP_W-1:0] flip_r = '0;
  logic              flip_waiting_r = 1'b0;

  assign tmr_load  = `FIFO_TMR_BITS(load);
  assign tmr_vote  = `FIFO_TMR_BITS(vote);
  assign copy_d[0] = `FIFO_TMR_BITS(u_copy_0.i_d);
  assign copy_d[1] = `FIFO_TMR_BITS(u_copy_1.i_d);
  assign copy_d[2] = `FIFO_TMR_BITS(u_copy_2.i_d);
  assign copy_q[0] = `FIFO_TMR_BITS(u_copy_0.q_r);
  assign copy_q[1] = `FIFO_TMR_BITS(u_copy_1.q_r);
  assign copy_q[2] = `FIFO_TMR_BITS(u_copy_2.q_r);

  always_ff @(posedge i_clk) begin
    upset_done_r <= upset_done_r || (i_flip != '0);
    flip_r       <= i_rst_n ? i_flip : '0;
  end

  always_comb begin
    assume ((i_flip & (i_flip - 1'b1)) == '0);
    assume (UPSET != 0 || i_flip == '0);
    assume (!upset_done_r || i_flip == '0);
    for (int copy = 0; copy < 3; copy++) begin
      assume (copy_d[copy] == (tmr_load ^ i_flip[copy*COPY_W+:COPY_W]));
    end
  end

  // ==========================================================================
  // Tagged record
  // ==========================================================================
  // One push picked by the solver carries a tag in its lowest and highest
  // bit, every other record is zero. The FIFO moves every bit of a record
  // along the same path, so the tag shows where the record goes. The
  // harness counts the records ahead of the tagged one, so the pick covers
  // every position: each kept push leaves exactly once and in push order.
  rec_state_e              tag_state_r = REC_IDLE;
  logic       [ OCC_W-1:0] occ_r = '0;
  logic       [ OCC_W-1:0] ahead_r;
  logic       [WAIT_W-1:0] stall_r = '0;
  logic       [WAIT_W-1:0] empty_r = '0;
  logic                    pick;
  logic                    kept;
  logic                    tag_slot;
  logic       [       1:0] pop_tag;

  assign pick      = i_rst_n && i_push && i_pick && tag_state_r == REC_IDLE;
  assign push_data = {pick, {(REC_W - 2) {1'b0}}, pick};
  assign pop_tag   = {pop_data[REC_W-1], pop_data[0]};
  assign kept      = i_push && !push_drop;
  assign tag_slot  = i_pop && tag_state_r == REC_WAIT && ahead_r == '0;

  always_ff @(posedge i_clk) begin
    flip_waiting_r <= flip_waiting_r || (flip_r != '0 && tag_state_r == REC_WAIT);
    if (i_rst_n) begin
      occ_r   <= occ_r + OCC_W'(kept) - OCC_W'(i_pop);
      stall_r <= (occ_r != '0 && !i_pop) ? stall_r + 1'b1 : '0;
      empty_r <= (occ_r != '0 && !pop_valid) ? empty_r + 1'b1 : '0;
      if (pick) begin
        tag_state_r <= push_drop ? REC_DROPPED : REC_WAIT;
        ahead_r     <= occ_r - OCC_W'(i_pop);
      end else if (tag_state_r == REC_WAIT) begin
        if (tag_slot) begin
          tag_state_r <= REC_DONE;
        end else if (i_pop) begin
          ahead_r <= ahead_r - 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (!first_r) begin
      // Counts, and a drop only for a push that finds the FIFO full
      assert (occ_r <= OCC_W'(CAPACITY));
      assert (!pop_valid || occ_r != '0);
      assert (!push_drop || i_push);
      assert (!push_drop || occ_r >= OCC_W'(2 * FIFO_WORDS + 1));

      // The tagged record leaves in its place and no other record is tagged
      assert (!pop_valid || !pop_bad);
      if (tag_slot) begin
        assert (pop_tag == 2'b11);
      end else if (i_pop) begin
        assert (pop_tag == 2'b00);
      end
      assert (tag_state_r != REC_WAIT || ahead_r < occ_r);

      // A record is offered within STALL cycles of the FIFO holding one
      if (OFFER != 0) begin
        assert (empty_r < WAIT_W'(STALL));
      end

      // With a reader that pops every valid record, a FIFO that holds a
      // record pops one at least every STALL cycles, so a record with k
      // records ahead leaves within (k + 1) x STALL cycles.
      if (DRAIN != 0) begin
        assert (stall_r < WAIT_W'(STALL));
      end
    end
  end

  // ==========================================================================
  // Strengthening for induction
  // ==========================================================================
  // The records of the FIFO, oldest first: the output queue, the word read
  // two cycles ago (at the wrapper output), the word read one cycle ago (at
  // the RAM output), the RAM words from the read pointer, and the staging
  // register. Every stored record is zero but for its tag bits, every
  // stored word carries a valid code, and exactly the record at position
  // ahead_r carries the tag while the tagged record waits.
  localparam int PART_CHECK_W = ino_secded_pkg::secded_check_w(REC_W);

  function automatic logic [1:0] rec_tag(input logic [REC_W-1:0] data);
    return {data[REC_W-1], data[0]};
  endfunction

  function automatic logic rec_clean(input logic [REC_W-1:0] data);
    return data[REC_W-2:1] == '0;
  endfunction

  localparam ino_secded_pkg::secded_matrix_t MATRIX = ino_secded_pkg::secded_matrix(
      REC_W, PART_CHECK_W
  );

  function automatic logic [PART_CHECK_W-1:0] tag_check(input logic [1:0] tag);
    return (tag[0] ? MATRIX[0][PART_CHECK_W-1:0] : '0)
           ^ (tag[1] ? MATRIX[REC_W-1][PART_CHECK_W-1:0] : '0);
  endfunction

  localparam int STORE_W = 2 * REC_W + 2 * PART_CHECK_W;

  function automatic logic word_clean(input logic [STORE_W-1:0] word);
    logic [REC_W-1:0] lo;
    logic [REC_W-1:0] hi;
    lo = word[REC_W-1:0];
    hi = word[2*REC_W-1:REC_W];
    return rec_clean(lo) && rec_clean(hi)
           && word[2*REC_W+:PART_CHECK_W] == tag_check(rec_tag(lo))
           && word[2*REC_W+PART_CHECK_W+:PART_CHECK_W] == tag_check(rec_tag(hi));
  endfunction

  logic [OCC_W-1:0] out_count;
  logic [OCC_W-1:0] flight;
  logic [OCC_W-1:0] ram_words;
  logic [OCC_W-1:0] base_wb;
  logic [OCC_W-1:0] base_rd;
  logic [OCC_W-1:0] base_ram;
  logic [OCC_W-1:0] base_lo;

  assign out_count = OCC_W'(u_fifo.out_count_r);
  assign flight    = OCC_W'(u_fifo.flight);
  assign ram_words = OCC_W'(u_fifo.ram_words_r);
  assign base_wb   = out_count;
  assign base_rd   = out_count + (u_fifo.u_edac_ram.rvalid_r ? OCC_W'(2) : '0);
  assign base_ram  = out_count + OCC_W'(2) * flight;
  assign base_lo   = base_ram + OCC_W'(2) * ram_words;

  always_comb begin
    if (!first_r && i_rst_n) begin
      assert (occ_r == base_lo + OCC_W'(u_fifo.lo_valid_r));
      assert (u_fifo.read_r == {u_fifo.u_edac_ram.rvalid_r, u_fifo.u_edac_ram.owner_read_r});
      assert (u_fifo.wr_ptr_r == u_fifo.rd_ptr_r + RAM_AW'(u_fifo.ram_words_r));
      assert (u_fifo.out_wr_r == 3'((int'(u_fifo.out_rd_r) + int'(u_fifo.out_count_r)) % OUT_RECORDS));
      assert (u_fifo.out_rd_r < OUT_RECORDS && u_fifo.out_wr_r < OUT_RECORDS);
      assert (u_fifo.ram_words_r <= FIFO_WORDS);
      assert (u_fifo.ram_full == (u_fifo.ram_words_r == FIFO_WORDS));
      assert (u_fifo.ram_empty == (u_fifo.ram_words_r == 0));
      assert (u_fifo.out_valid_r == (u_fifo.out_count_r != 0));
      assert (u_fifo.out_committed <= OUT_RECORDS);
      assert (!u_fifo.u_edac_ram.walk_read_r && !u_fifo.u_edac_ram.hold_valid_r);

      // A copy differs from its vote only by the flip of the last cycle
      for (int copy = 0; copy < 3; copy++) begin
        assert (copy_q[copy] == (tmr_vote ^ flip_r[copy*COPY_W+:COPY_W]));
      end

      // Output queue
      for (int k = 0; k < OUT_RECORDS; k++) begin
        if (k < int'(u_fifo.out_count_r)) begin
          assert (rec_clean(u_fifo.out_data_r[(int'(u_fifo.out_rd_r) + k) % OUT_RECORDS]));
          assert (!u_fifo.out_bad_r[(int'(u_fifo.out_rd_r) + k) % OUT_RECORDS]);
          assert (rec_tag(u_fifo.out_data_r[(int'(u_fifo.out_rd_r) + k) % OUT_RECORDS])
                  == ((tag_state_r == REC_WAIT && ahead_r == OCC_W'(k)) ? 2'b11 : 2'b00));
        end
      end

      // Word at the wrapper output
      if (u_fifo.u_edac_ram.rvalid_r) begin
        assert (u_fifo.u_edac_ram.rerr_r == '0);
        for (int half = 0; half < 2; half++) begin
          assert (rec_clean(u_fifo.ram_rdata[half*REC_W+:REC_W]));
          assert (rec_tag(u_fifo.ram_rdata[half*REC_W+:REC_W])
                  == ((tag_state_r == REC_WAIT && ahead_r == base_wb + OCC_W'(half)) ? 2'b11 : 2'b00));
        end
      end

      // Word at the RAM output
      if (u_fifo.u_edac_ram.owner_read_r) begin
        assert (word_clean(u_fifo.u_edac_ram.ram_rdata));
        for (int half = 0; half < 2; half++) begin
          assert (rec_tag(u_fifo.u_edac_ram.ram_rdata[half*REC_W+:REC_W])
                  == ((tag_state_r == REC_WAIT && ahead_r == base_rd + OCC_W'(half)) ? 2'b11 : 2'b00));
        end
      end

      // RAM words
      for (int w = 0; w < FIFO_WORDS; w++) begin
        if (w < int'(u_fifo.ram_words_r)) begin
          assert (word_clean(u_fifo.u_edac_ram.u_ram.mem[RAM_AW'(int'(u_fifo.rd_ptr_r) + w)]));
          for (int half = 0; half < 2; half++) begin
            assert (rec_tag(u_fifo.u_edac_ram.u_ram.mem[RAM_AW'(int'(u_fifo.rd_ptr_r) + w)][half*REC_W+:REC_W])
                    == ((tag_state_r == REC_WAIT && ahead_r == base_ram + OCC_W'(2 * w + half))
                        ? 2'b11 : 2'b00));
          end
        end
      end

      // Staging register
      if (u_fifo.lo_valid_r) begin
        assert (rec_clean(u_fifo.lo_data_r));
        assert (rec_tag(u_fifo.lo_data_r)
                == ((tag_state_r == REC_WAIT && ahead_r == base_lo) ? 2'b11 : 2'b00));
      end
    end
  end

  // The tagged record passes, and a push is dropped
  always_comb begin
    if (!first_r) begin
      cover (tag_state_r == REC_DONE);
      cover (tag_state_r == REC_DROPPED);
      if (UPSET != 0) begin
        cover (flip_r != '0 && tag_state_r == REC_WAIT && u_fifo.ram_full);
        cover (flip_waiting_r && tag_state_r == REC_DONE);
      end
    end
  end

endmodule
