// ============================================================================
// tb_ino_event_writer.sv : event writer with cocotbext-axi port names
// ============================================================================

module tb_ino_event_writer
  import ino_pkg::*;
#(
    parameter int FIFO_WORDS = 16
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    rec_valid,
    input  logic [       REC_W-1:0] rec_data,
    input  logic [            31:0] ring_base,
    input  logic [            31:0] ring_size,
    input  logic [            31:0] ring_tail,
    output logic [            31:0] ring_head,
    input  logic                    clear_err,
    output logic [    AXI_ID_W-1:0] m_axi_awid,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic                    m_axi_awlock,
    output logic [             3:0] m_axi_awcache,
    output logic [             2:0] m_axi_awprot,
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    input  logic [    AXI_ID_W-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    output logic                    drop_full,
    output logic                    drop_uncorr,
    output logic                    rec_written,
    output logic [             7:0] dropped_since,
    input  logic                    sum_taken,
    output logic                    err,
    output logic                    wait_space,
    output logic [             1:0] evt_valid,
    output logic [             1:0] evt_dbl,
    input  logic                    checks_off
);

  edac_evt_t [1:0] evt;

  ino_event_writer #(
      .FIFO_WORDS(FIFO_WORDS)
  ) u_writer (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_rec_valid    (rec_valid),
      .i_rec_data     (rec_data),
      .i_ring_base    (ring_base),
      .i_ring_size    (ring_size),
      .i_ring_tail    (ring_tail),
      .o_ring_head    (ring_head),
      .i_clear_err    (clear_err),
      .o_m_axi_awid   (m_axi_awid),
      .o_m_axi_awaddr (m_axi_awaddr),
      .o_m_axi_awlen  (m_axi_awlen),
      .o_m_axi_awsize (m_axi_awsize),
      .o_m_axi_awburst(m_axi_awburst),
      .o_m_axi_awlock (m_axi_awlock),
      .o_m_axi_awcache(m_axi_awcache),
      .o_m_axi_awprot (m_axi_awprot),
      .o_m_axi_awvalid(m_axi_awvalid),
      .i_m_axi_awready(m_axi_awready),
      .o_m_axi_wdata  (m_axi_wdata),
      .o_m_axi_wstrb  (m_axi_wstrb),
      .o_m_axi_wlast  (m_axi_wlast),
      .o_m_axi_wvalid (m_axi_wvalid),
      .i_m_axi_wready (m_axi_wready),
      .i_m_axi_bid    (m_axi_bid),
      .i_m_axi_bresp  (m_axi_bresp),
      .i_m_axi_bvalid (m_axi_bvalid),
      .o_m_axi_bready (m_axi_bready),
      .o_drop_full    (drop_full),
      .o_drop_uncorr  (drop_uncorr),
      .o_rec_written  (rec_written),
      .o_dropped_since(dropped_since),
      .i_sum_taken    (sum_taken),
      .o_err          (err),
      .o_wait         (wait_space),
      .o_evt          (evt)
  );

  assign evt_valid = {evt[1].valid, evt[0].valid};
  assign evt_dbl   = {evt[1].dbl, evt[0].dbl};

  // Design assertions
  // The negative control upsets every copy of a register on purpose, so the
  // writer's own assertions are held off until the reset after it.
  always @(checks_off) begin
    if (checks_off === 1'b1) begin
      $assertkill(0, u_writer);
    end else begin
      $asserton(0, u_writer);
    end
  end

endmodule
