// ============================================================================
// ino_regs_window.sv : host window access engine with timeout
// ============================================================================

module ino_regs_window
  import ino_pkg::*;
#(
    parameter int WINDOWS = 5,
    parameter int TIMEOUT = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // Access from the register file
    input  logic                   i_start,
    input  logic [    WINDOWS-1:0] i_select,
    input  logic                   i_we,
    input  logic [AXIL_ADDR_W-1:0] i_addr,
    input  logic [AXIL_DATA_W-1:0] i_wdata,
    output logic                   o_busy,
    output logic                   o_done,
    output logic                   o_err,
    output logic [AXIL_DATA_W-1:0] o_rdata,

    // Unit windows
    output host_req_t [WINDOWS-1:0] o_req,
    input  host_rsp_t [WINDOWS-1:0] i_rsp
);

  localparam int COUNT_W = $clog2(TIMEOUT);

  logic                   busy_r;
  logic                   busy_nxt;
  logic                   req_r;
  logic [    WINDOWS-1:0] select_r;
  logic [    WINDOWS-1:0] select_nxt;
  logic                   we_r;
  logic [AXIL_ADDR_W-1:0] addr_r;
  logic [AXIL_DATA_W-1:0] wdata_r;
  logic [    COUNT_W-1:0] count_r;
  logic [    COUNT_W-1:0] count_nxt;
  logic                   done_r;
  logic                   done_nxt;
  logic                   err_r;
  logic [AXIL_DATA_W-1:0] rdata_r;

  logic                   ack;
  logic                   ack_err;
  logic [AXIL_DATA_W-1:0] ack_rdata;
  logic                   expired;

  // ==========================================================================
  // Response of the selected unit
  // ==========================================================================
  always_comb begin
    ack       = 1'b0;
    ack_err   = 1'b0;
    ack_rdata = '0;
    for (int k = 0; k < WINDOWS; k++) begin
      if (select_r[k]) begin
        ack       = i_rsp[k].ack;
        ack_err   = i_rsp[k].err;
        ack_rdata = i_rsp[k].rdata;
      end
    end
  end

  assign expired = (count_r == COUNT_W'(TIMEOUT - 1));

  // ==========================================================================
  // Access state
  // ==========================================================================
  // An acknowledge that comes after the timeout is ignored, because the
  // access has already ended with SLVERR.
  always_comb begin
    busy_nxt   = busy_r;
    select_nxt = select_r;
    count_nxt  = count_r;
    done_nxt   = 1'b0;
    if (i_start) begin
      busy_nxt   = 1'b1;
      select_nxt = i_select;
      count_nxt  = '0;
    end else if (busy_r && !req_r) begin
      count_nxt = count_r + 1'b1;
      if (ack || expired) begin
        busy_nxt   = 1'b0;
        select_nxt = '0;
        done_nxt   = 1'b1;
      end
    end
  end

  ino_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_busy (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (busy_nxt),
      .o_q    (busy_r)
  );

  ino_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_req (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (i_start),
      .o_q    (req_r)
  );

  ino_tmr_reg #(
      .WIDTH      (WINDOWS),
      .RESET_VALUE('0)
  ) u_select (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (select_nxt),
      .o_q    (select_r)
  );

  ino_tmr_reg #(
      .WIDTH      (COUNT_W),
      .RESET_VALUE('0)
  ) u_count (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (count_nxt),
      .o_q    (count_r)
  );

  ino_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_done (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (done_nxt),
      .o_q    (done_r)
  );

  // Request to the unit
  ino_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_we (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_start),
      .i_d    (i_we),
      .o_q    (we_r)
  );

  ino_tmr_reg #(
      .WIDTH      (AXIL_ADDR_W),
      .RESET_VALUE('0)
  ) u_addr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_start),
      .i_d    (i_addr),
      .o_q    (addr_r)
  );

  ino_tmr_reg #(
      .WIDTH      (AXIL_DATA_W),
      .RESET_VALUE('0)
  ) u_wdata (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_start),
      .i_d    (i_wdata),
      .o_q    (wdata_r)
  );

  // The result stays plain, because an upset changes one response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= 1'b0;
    end else if (done_nxt) begin
      err_r    <= ~ack | ack_err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (busy_r && !req_r) begin
      rdata_r <= (ack && !ack_err) ? ack_rdata : '0;
    end
  end

  always_comb begin
    for (int k = 0; k < WINDOWS; k++) begin
      o_req[k].req   = req_r & select_r[k];
      o_req[k].we    = we_r;
      o_req[k].addr  = addr_r;
      o_req[k].wdata = wdata_r;
    end
  end

  assign o_busy  = busy_r;
  assign o_done  = done_r;
  assign o_err   = err_r;
  assign o_rdata = rdata_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_start_idle :
  assert property (i_start |-> !busy_r);
  a_one_hot :
  assert property (i_start |-> $onehot(i_select));
  a_done_bound :
  assert property (i_rst_n && i_start |-> ##[2:TIMEOUT+2] done_r);
  a_single_window :
  assert property ($onehot0(select_r));
`endif

endmodule
