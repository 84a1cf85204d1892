// ============================================================================
// ino_regs_mf_status.sv : matched-filter status, counters and read-back
// ============================================================================

module ino_regs_mf_status
  import ino_pkg::*;
  import ino_regs_pkg::*;
#(
    parameter int TARGETS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read address of the register file
    input  logic [AXIL_ADDR_W-1:0] i_addr,
    output logic                   o_rvalid,
    output logic [AXIL_DATA_W-1:0] o_rdata,

    // Configuration read-back
    input logic [TARGETS-1:0][MF_THR_W-1:0] i_mf_thr,
    input logic [TARGETS-1:0][MF_THR_W-1:0] i_mf_excl_thr,

    // Signature table
    input logic                i_sig_pending,
    input logic [MF_GEN_W-1:0] i_sig_gen,
    input logic                i_sig_err,

    // Per-target run outcomes, one cycle
    input logic [TARGETS-1:0] i_tgt_disabled,
    input logic [TARGETS-1:0] i_tgt_low_q,
    input logic [TARGETS-1:0] i_tgt_range,
    input logic [TARGETS-1:0] i_tgt_sig_uncorr
);

  localparam int INDEX_W = $clog2(MAX_TARGETS);

  // ==========================================================================
  // Declarations
  // ==========================================================================
  logic [     TARGETS-1:0][MF_OUTCOMES-1:0][31:0] count_r;
  logic [     TARGETS-1:0][MF_OUTCOMES-1:0]       count_inc;
  logic [     INDEX_W-1:0]                        index;
  logic [     INDEX_W-1:0]                        count_index;
  logic [MF_OUTCOME_W-1:0]                        outcome;
  logic                                           thr_read;
  logic                                           excl_read;
  logic                                           count_read;

  // ==========================================================================
  // Per-target outcome counters
  // ==========================================================================
  for (genvar k = 0; k < TARGETS; k++) begin : g_target
    always_comb begin
      count_inc[k]                   = '0;
      count_inc[k][MFCNT_DISABLED]   = i_tgt_disabled[k];
      count_inc[k][MFCNT_LOW_Q]      = i_tgt_low_q[k];
      count_inc[k][MFCNT_RANGE]      = i_tgt_range[k];
      count_inc[k][MFCNT_SIG_UNCORR] = i_tgt_sig_uncorr[k];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int c = 0; c < MF_OUTCOMES; c++) begin
          count_r[k][c] <= '0;
        end
      end else begin
        for (int c = 0; c < MF_OUTCOMES; c++) begin
          if (count_inc[k][c]) begin
            count_r[k][c] <= count_r[k][c] + 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Read-back
  // ==========================================================================
  // Words of the targets from TARGETS up are unmapped
  assign index = i_addr[2+:INDEX_W];
  assign count_index = i_addr[4+:INDEX_W];
  assign outcome = i_addr[2+:MF_OUTCOME_W];
  assign thr_read = (i_addr >= REG_MF_THR) && (i_addr < REG_MF_THR + AXIL_ADDR_W'(4 * TARGETS));
  assign excl_read  = (i_addr >= REG_MF_EXCL_THR) &&
      (i_addr < REG_MF_EXCL_THR + AXIL_ADDR_W'(4 * TARGETS));
  assign count_read = (i_addr >= REG_MF_COUNTERS) &&
      ({1'b0, i_addr} < {1'b0, REG_MF_COUNTERS} + (AXIL_ADDR_W + 1)'(16 * TARGETS));

  always_comb begin
    o_rvalid = 1'b1;
    o_rdata  = '0;
    if (i_addr == REG_SIG_STATUS) begin
      o_rdata = {16'd0, i_sig_gen, 6'd0, i_sig_err, i_sig_pending};
    end else if (thr_read || excl_read || count_read) begin
      for (int k = 0; k < TARGETS; k++) begin
        if (thr_read && int'(index) == k) begin
          o_rdata = i_mf_thr[k];
        end
        if (excl_read && int'(index) == k) begin
          o_rdata = i_mf_excl_thr[k];
        end
        if (count_read && int'(count_index) == k) begin
          o_rdata = count_r[k][outcome];
        end
      end
    end else begin
      o_rvalid = 1'b0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);
  for (genvar k = 0; k < TARGETS; k++) begin : g_assert
    for (genvar c = 0; c < MF_OUTCOMES; c++) begin : g_outcome
      a_count_steps :
      assert property (i_rst_n ##1 (count_r[k][c] != $past(
          count_r[k][c]
      )) |-> $past(
          count_inc[k][c]
      ) && count_r[k][c] == $past(
          count_r[k][c]
      ) + 32'd1);
    end
  end

  initial begin
    assert (TARGETS >= 1 && TARGETS <= MAX_TARGETS)
    else $fatal(1, "ino_regs_mf_status: TARGETS out of range");
  end
`endif

endmodule
