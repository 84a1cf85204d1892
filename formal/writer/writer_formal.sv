// ============================================================================
// writer_formal.sv : proof harness, event writer progress to the W channel
// ============================================================================

module writer_formal
  import ino_pkg::*;
#(
    parameter  int FIFO_WORDS = 2,
    parameter  int BOUND      = 8,
    parameter  int UPSET      = 0,
    localparam int PTR_W      = 32,
    localparam int HALF_W     = PTR_W / 2,
    localparam int LEN_W      = 5,
    localparam int INDEX_W    = 3,
    localparam int FLIGHT     = 4,
    localparam int AVAIL_W    = $clog2(2 * FIFO_WORDS + 8) + 1,
    localparam int ADDR_W     = AXI_ADDR_W - 4,
    localparam int SAMPLE_W   = 7 * HALF_W + 5 + ADDR_W + ADDR_W / 2,
    localparam int SPAN_W     = 3 * PTR_W + 3 + AXI_ADDR_W,
    localparam int COPY_W     = 1 + 4 + PTR_W + SAMPLE_W + SPAN_W + 3 * LEN_W + 1 + LEN_W + 1
                                + 2 * PTR_W + AVAIL_W + 3 * INDEX_W + 2 * LEN_W + 1 + 1 + 8 + 8
                                + FLIGHT * (2 * LEN_W + PTR_W),
    localparam int BIT_W      = $clog2(COPY_W)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_rec_valid,
    input logic             i_sum_taken,
    input logic             i_flip,
    input logic [      1:0] i_flip_copy,
    input logic [BIT_W-1:0] i_flip_bit
);

  localparam int RING_RECORDS = 256;
  localparam int COUNT_W = 8;

  logic [          31:0] ring_head;
  logic [  AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [           7:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic                  awlock;
  logic [           3:0] awcache;
  logic [           2:0] awprot;
  logic                  awvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic                  wlast;
  logic                  wvalid;
  logic                  bvalid;
  logic                  bready;
  logic                  drop_full;
  logic                  drop_uncorr;
  logic                  rec_written;
  logic [           7:0] dropped_since;
  logic                  err;
  logic                  wait_out;
  edac_evt_t [1:0]       evt;

  ino_event_writer #(
      .FIFO_WORDS(FIFO_WORDS)
  ) u_writer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rec_valid    (i_rec_valid),
      .i_rec_data     ('0),
      .i_ring_base    ('0),
      .i_ring_size    (32'(RING_RECORDS)),
      .i_ring_tail    (ring_head),
      .o_ring_head    (ring_head),
      .i_clear_err    (1'b0),
      .o_m_axi_awid   (awid),
      .o_m_axi_awaddr (awaddr),
      .o_m_axi_awlen  (awlen),
      .o_m_axi_awsize (awsize),
      .o_m_axi_awburst(awburst),
      .o_m_axi_awlock (awlock),
      .o_m_axi_awcache(awcache),
      .o_m_axi_awprot (awprot),
      .o_m_axi_awvalid(awvalid),
      .i_m_axi_awready(1'b1),
      .o_m_axi_wdata  (wdata),
      .o_m_axi_wstrb  (wstrb),
      .o_m_axi_wlast  (wlast),
      .o_m_axi_wvalid (wvalid),
      .i_m_axi_wready (1'b1),
      .i_m_axi_bid    ('0),
      .i_m_axi_bresp  (2'b00),
      .i_m_axi_bvalid (bvalid),
      .o_m_axi_bready (bready),
      .o_drop_full    (drop_full),
      .o_drop_uncorr  (drop_uncorr),
      .o_rec_written  (rec_written),
      .o_dropped_since(dropped_since),
      .i_sum_taken    (i_sum_taken),
      .o_err          (err),
      .o_wait         (wait_out),
      .o_evt          (evt)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Reset in the first cycle only. AW and W are always ready, each burst is
  // answered OKAY in the cycle after its last beat, and the host reads every
  // record at once (TAIL follows HEAD), so the ring of 256 records always
  // has space.
  logic               first_r = 1'b1;
  logic [        2:0] b_owed_r = '0;
  logic [COUNT_W-1:0] held_r = '0;
  logic [COUNT_W-1:0] idle_r = '0;
  logic               beat;
  logic               kept;

  assign beat   = wvalid;
  assign kept   = u_writer.rec_valid_r && !drop_full;
  assign bvalid = (b_owed_r != '0);

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (i_rst_n) begin
      b_owed_r <= b_owed_r + 3'(beat && wlast) - 3'(bvalid && bready);
      held_r   <= held_r + COUNT_W'(kept) - COUNT_W'(beat);
      idle_r   <= (held_r != '0 && !beat) ? idle_r + 1'b1 : '0;
    end
  end

  always_comb begin
    assume (i_rst_n == !first_r);
  end

  // ==========================================================================
  // Upset
  // ==========================================================================
  // With UPSET set, the script cuts the D input of every copy of the
  // writer's own triplicated registers (not the FIFO's, which have proofs of
  // their own). Each copy takes its register's load, except that in one
  // cycle chosen by the solver one bit of one copy is flipped, and never
  // again after. The solver picks the copy and the bit by index rather than
  // by a one-hot vector over every copy bit, and the copies are not compared
  // with their vote in every cycle, because either made the unrolling to
  // depth 30 many times slower. Each copy lays out its registers in the
  // order of WRITER_TMR_BITS.
`define WRITER_TMR_BITS(SIGNAL) { \
    u_writer.u_rec_valid_reg.SIGNAL, u_writer.u_ctl_reg.SIGNAL, u_writer.u_size_reg.SIGNAL, \
    u_writer.u_sample_reg.SIGNAL, u_writer.u_span_reg.SIGNAL, u_writer.u_limit_reg.SIGNAL, \
    u_writer.u_len_reg.SIGNAL, u_writer.u_issue_ptr_reg.SIGNAL, u_writer.u_head_reg.SIGNAL, \
    u_writer.u_avail_reg.SIGNAL, u_writer.u_aw_index_reg.SIGNAL, u_writer.u_w_index_reg.SIGNAL, \
    u_writer.u_b_index_reg.SIGNAL, u_writer.u_beat_reg.SIGNAL, u_writer.u_bready_reg.SIGNAL, \
    u_writer.u_err_reg.SIGNAL, u_writer.u_written_reg.SIGNAL, u_writer.u_dropped_reg.SIGNAL, \
    u_writer.g_burst[0].u_issued_reg.SIGNAL, u_writer.g_burst[0].u_good_reg.SIGNAL, \
    u_writer.g_burst[1].u_issued_reg.SIGNAL, u_writer.g_burst[1].u_good_reg.SIGNAL, \
    u_writer.g_burst[2].u_issued_reg.SIGNAL, u_writer.g_burst[2].u_good_reg.SIGNAL, \
    u_writer.g_burst[3].u_issued_reg.SIGNAL, u_writer.g_burst[3].u_good_reg.SIGNAL}

  logic [COPY_W-1:0] tmr_load;
  logic [COPY_W-1:0] copy_d       [3];
  logic [COPY_W-1:0] flip_mask;
  logic              upset_done_r = 1'b0;
  logic              flip_r = 1'b0;
  logic              flip_seen_r = 1'b0;

  assign tmr_load  = `WRITER_TMR_BITS(load);
  assign copy_d[0] = `WRITER_TMR_BITS(u_copy_0.i_d);
  assign copy_d[1] = `WRITER_TMR_BITS(u_copy_1.i_d);
  assign copy_d[2] = `WRITER_TMR_BITS(u_copy_2.i_d);
  assign flip_mask = COPY_W'(1) << i_flip_bit;

  always_ff @(posedge i_clk) begin
    upset_done_r <= upset_done_r || i_flip;
    flip_r       <= i_rst_n && i_flip;
    flip_seen_r  <= flip_seen_r || (flip_r && held_r != '0);
  end

  always_comb begin
    assume (i_flip_copy < 2'd3);
    assume (i_flip_bit < BIT_W'(COPY_W));
    assume (UPSET != 0 || !i_flip);
    assume (!upset_done_r || !i_flip);
    for (int copy = 0; copy < 3; copy++) begin
      if (i_flip && i_flip_copy == 2'(copy)) begin
        assume (copy_d[copy] == (tmr_load ^ flip_mask));
      end else begin
        assume (copy_d[copy] == tmr_load);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // While the writer holds a record, a W beat comes within BOUND cycles
  always_comb begin
    if (!first_r) begin
      assert (idle_r < COUNT_W'(BOUND));
    end
  end

  // Bursts go out, and a record waits for the next sizing pass
  always_comb begin
    if (!first_r) begin
      cover (beat && wlast && held_r == COUNT_W'(2));
      cover (idle_r == COUNT_W'(4));
      if (UPSET != 0) begin
        cover (flip_r && u_writer.o_m_axi_awvalid);
        cover (flip_seen_r && beat && wlast);
      end
    end
  end

endmodule
