// ============================================================================
// sig_formal.sv : proof harness, signature table accesses and commit timing
// ============================================================================

module sig_formal
  import ino_pkg::*;
#(
    parameter  int TARGETS   = 2,
    parameter  int DET_BANDS = 8,
    localparam int WORDS     = sig_words(DET_BANDS, TARGETS),
    localparam int AW        = $clog2(WORDS),
    localparam int EN_W      = TARGETS
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_rd,
    input logic      [AW-1:0] i_rd_addr,
    input logic               i_block_start,
    input logic               i_commit,
    input host_req_t          i_host
);

  // ==========================================================================
  // Table
  // ==========================================================================
  logic                     rd_valid;
  logic      [   SIG_W-1:0] rd_data;
  logic                     rd_err;
  logic                     swap;
  host_rsp_t                host_rsp;
  logic      [    EN_W-1:0] target_en;
  logic                     ready;
  logic                     pending;
  logic                     busy;
  logic      [MF_GEN_W-1:0] gen;
  logic                     err;
  edac_evt_t [         1:0] evt;

  ino_sig_table #(
      .TARGETS  (TARGETS),
      .DET_BANDS(DET_BANDS)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rd         (i_rd),
      .i_rd_addr    (i_rd_addr),
      .o_rd_valid   (rd_valid),
      .o_rd_data    (rd_data),
      .o_rd_err     (rd_err),
      .i_block_start(i_block_start),
      .i_commit     (i_commit),
      .o_swap       (swap),
      .i_host       (i_host),
      .o_host       (host_rsp),
      .o_target_en  (target_en),
      .o_ready      (ready),
      .o_pending    (pending),
      .o_busy       (busy),
      .o_gen        (gen),
      .o_err        (err),
      .o_evt        (evt)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Reset in the first cycle only. Run reads wait for the reset sweep and
  // stay in range, and the host has one access in flight at a time.
  logic first_r = 1'b1;
  logic host_open_r = 1'b0;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!i_rst_n) begin
      host_open_r <= 1'b0;
    end else if (i_host.req) begin
      host_open_r <= 1'b1;
    end else if (host_rsp.ack) begin
      host_open_r <= 1'b0;
    end
  end

  always_comb begin
    assume (i_rst_n == !first_r);
    assume (!i_rd || ready);
    assume (int'(i_rd_addr) < WORDS);
    assume (!i_host.req || !host_open_r);
  end

  // ==========================================================================
  // Reference commit state
  // ==========================================================================
  // A request stays open from the cycle after the commit to its swap.
  logic                request_open_r = 1'b0;
  logic [MF_GEN_W-1:0] swaps_r = '0;
  logic                active_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_open_r <= 1'b0;
      swaps_r        <= '0;
      active_r       <= 1'b0;
    end else begin
      request_open_r <= !swap && (request_open_r || i_commit);
      swaps_r        <= swaps_r + MF_GEN_W'(swap);
      active_r       <= active_r ^ swap;
    end
  end

  // ==========================================================================
  // Accesses of each copy
  // ==========================================================================
  logic            sweep_on;
  logic            active_now;
  logic [1:0][4:0] access;

  assign sweep_on   = (u_dut.ctl_r.state == 2'd0);
  assign active_now = u_dut.active_now;

  for (genvar j = 0; j < 2; j++) begin : g_copy
    logic is_active;

    assign is_active = (active_now == 1'(j));
    assign access[j] = {
      sweep_on,
      is_active && u_dut.own_go,
      is_active && u_dut.cp_go,
      !is_active && u_dut.cp_r.wr_v,
      !is_active && u_dut.hst_go
    };
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (!first_r && i_rst_n) begin
`ifdef ACCESS
      for (int j = 0; j < 2; j++) begin
        // one access per copy and cycle, writes only to the shadow
        assert ((access[j] & (access[j] - 5'd1)) == '0);
        assert (u_dut.ram_req[j] == (access[j] != '0));
        assert (!u_dut.ram_we[j] || sweep_on || (active_now != 1'(j)));
      end
`endif

`ifdef COMMIT
      // swap only at a block start with a request from an earlier cycle
      assert (!swap || (i_block_start && request_open_r));

      // an open request swaps at the first block start with the table idle
      assert (!(request_open_r && i_block_start && ready && !busy) || swap);

      // once per request: state, generation and copy select follow the swaps
      assert (pending == request_open_r);
      assert (gen == swaps_r);
      assert (u_dut.ctl_r.active == active_r);
      assert (!swap || ready);
`endif
    end
  end

endmodule
