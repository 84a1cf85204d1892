// ============================================================================
// writer_formal.sv : proof harness, event writer progress to the W channel
// ============================================================================

module writer_formal
  import ino_pkg::*;
#(
    parameter int FIFO_WORDS = 2,
    parameter int BOUND      = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rec_valid,
    input logic i_sum_taken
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
      b_owed_r <= b_owed_r + 3'(beat && wlast) - 3'(bvalid);
      held_r   <= held_r + COUNT_W'(kept) - COUNT_W'(beat);
      idle_r   <= (held_r != '0 && !beat) ? idle_r + 1'b1 : '0;
    end
  end

  always_comb begin
    assume (i_rst_n == !first_r);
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
    end
  end

endmodule
