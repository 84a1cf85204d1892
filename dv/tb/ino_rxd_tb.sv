// ============================================================================
// ino_rxd_tb.sv : cocotb wrapper around the flagger top
// ============================================================================

module ino_rxd_tb
  import ino_pkg::*;
#(
    parameter int PIXELS        = 1024,
    parameter int IN_BANDS      = 256,
    parameter int DET_BANDS     = 64,
    parameter int LANES         = 4,
    parameter int BLOCK_LINES   = 8,
    parameter int WINDOW_BLOCKS = 8,
    parameter int FIFO_WORDS    = 256,
    parameter int SEGMENTS      = 4
) (
    input logic clk,
    input logic rst_n,

    // Sensor stream
    input  logic [BEAT_W-1:0] s_axis_tdata,
    input  logic              s_axis_tvalid,
    output logic              s_axis_tready,
    input  logic              s_axis_tlast,
    input  logic [       0:0] s_axis_tuser,

    input logic [TIME_W-1:0] time_tag,
    input logic              tag_count,

    // Testbench timing
    output logic [TIME_W-1:0] cycle_count,
    output logic              activity,

    // Register slave
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    // Memory master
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

    // Record tap and interrupt
    output logic             rec_valid,
    output logic [REC_W-1:0] rec_data,
    output logic             irq
);

  logic [TIME_W-1:0] dut_time_tag;

  // ==========================================================================
  // Cycle count and time tag
  // ==========================================================================
  // The count steps at every falling edge, the point where the tag of the
  // new cycle is due. With tag_count set the tag is time_tag plus the count,
  // and the environment offsets time_tag once, so Python needs no wake-up
  // every cycle.
  logic [TIME_W-1:0] cycle_count_r;

  initial begin
    cycle_count_r = '0;
  end

  always @(negedge clk) begin
    cycle_count_r <= cycle_count_r + 1'b1;
  end

  assign cycle_count  = cycle_count_r;
  assign dut_time_tag = tag_count ? time_tag + cycle_count_r : time_tag;

  // Cycles the observer must sample
  assign activity     = s_axis_tvalid | rec_valid;

  // ==========================================================================
  // Assertion control
  // ==========================================================================
  // A control test upsets all three copies of a triplicated register, which
  // the register's own assertions report. The test raises checks_off first,
  // so that its comparison with the model alone judges the run.
  logic checks_off;

  initial begin
    checks_off = 1'b0;
  end

  always @(posedge checks_off) begin
    $assertkill(0, u_dut);
  end

  // The synthesized netlist has its build fixed and takes no parameters
`ifdef INO_GATE_LEVEL
  ino_rxd_top u_dut (
`else
  ino_rxd_top #(
      .PIXELS       (PIXELS),
      .IN_BANDS     (IN_BANDS),
      .DET_BANDS    (DET_BANDS),
      .LANES        (LANES),
      .BLOCK_LINES  (BLOCK_LINES),
      .WINDOW_BLOCKS(WINDOW_BLOCKS),
      .FIFO_WORDS   (FIFO_WORDS),
      .SEGMENTS     (SEGMENTS)
  ) u_dut (
`endif
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_s_axis_tdata  (s_axis_tdata),
      .i_s_axis_tvalid (s_axis_tvalid),
      .o_s_axis_tready (s_axis_tready),
      .i_s_axis_tlast  (s_axis_tlast),
      .i_s_axis_tuser  (s_axis_tuser),
      .i_time_tag      (dut_time_tag),
      .i_s_axil_awaddr (s_axil_awaddr),
      .i_s_axil_awprot (s_axil_awprot),
      .i_s_axil_awvalid(s_axil_awvalid),
      .o_s_axil_awready(s_axil_awready),
      .i_s_axil_wdata  (s_axil_wdata),
      .i_s_axil_wstrb  (s_axil_wstrb),
      .i_s_axil_wvalid (s_axil_wvalid),
      .o_s_axil_wready (s_axil_wready),
      .o_s_axil_bresp  (s_axil_bresp),
      .o_s_axil_bvalid (s_axil_bvalid),
      .i_s_axil_bready (s_axil_bready),
      .i_s_axil_araddr (s_axil_araddr),
      .i_s_axil_arprot (s_axil_arprot),
      .i_s_axil_arvalid(s_axil_arvalid),
      .o_s_axil_arready(s_axil_arready),
      .o_s_axil_rdata  (s_axil_rdata),
      .o_s_axil_rresp  (s_axil_rresp),
      .o_s_axil_rvalid (s_axil_rvalid),
      .i_s_axil_rready (s_axil_rready),
      .o_m_axi_awid    (m_axi_awid),
      .o_m_axi_awaddr  (m_axi_awaddr),
      .o_m_axi_awlen   (m_axi_awlen),
      .o_m_axi_awsize  (m_axi_awsize),
      .o_m_axi_awburst (m_axi_awburst),
      .o_m_axi_awlock  (m_axi_awlock),
      .o_m_axi_awcache (m_axi_awcache),
      .o_m_axi_awprot  (m_axi_awprot),
      .o_m_axi_awvalid (m_axi_awvalid),
      .i_m_axi_awready (m_axi_awready),
      .o_m_axi_wdata   (m_axi_wdata),
      .o_m_axi_wstrb   (m_axi_wstrb),
      .o_m_axi_wlast   (m_axi_wlast),
      .o_m_axi_wvalid  (m_axi_wvalid),
      .i_m_axi_wready  (m_axi_wready),
      .i_m_axi_bid     (m_axi_bid),
      .i_m_axi_bresp   (m_axi_bresp),
      .i_m_axi_bvalid  (m_axi_bvalid),
      .o_m_axi_bready  (m_axi_bready),
      .o_rec_valid     (rec_valid),
      .o_rec_data      (rec_data),
      .o_irq           (irq)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // No port accepts a transfer while the block is in reset. The first reset
  // cycle is skipped because registered outputs clear at its end.
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n ##1 !rst_n |-> !s_axis_tready && !s_axil_awready && !s_axil_wready
               && !s_axil_arready && !m_axi_awvalid && !m_axi_wvalid
               && !m_axi_bready && !rec_valid);

endmodule
