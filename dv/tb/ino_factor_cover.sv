// ============================================================================
// ino_factor_cover.sv : functional cover points of the factorization engine
// ============================================================================

module ino_factor_cover (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_fact_done,
    input logic       i_low_count,
    input logic       i_abort,
    input logic       i_chol_pivot_fail,
    input logic       i_chol_range_fail,
    input logic       i_inv_fail,
    input logic       i_inv_done,
    input logic [2:0] i_step,
    input logic       i_stopped,
    input logic       i_abandon,
    input logic       i_host_mode,
    input logic       i_upload_open,
    input logic       i_bank_pending
);

  // ==========================================================================
  // Derived events
  // ==========================================================================
  localparam logic [2:0] STEP_INV = 3'd4;
  localparam logic [2:0] STEP_OUT = 3'd5;

  logic inv_pass;

  assign inv_pass = (i_step == STEP_INV) && i_inv_done && !i_inv_fail;

  // ==========================================================================
  // Cover points
  // ==========================================================================
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  c_engine_good           : cover property (i_fact_done);
  c_engine_low_count      : cover property (i_low_count);
  c_engine_pivot_fail     : cover property (i_chol_pivot_fail);
  c_engine_range_fail     : cover property (i_chol_range_fail || i_inv_fail);
  c_engine_abort          : cover property (i_abort);
  c_engine_discard_host   : cover property (inv_pass && i_host_mode);
  c_engine_discard_upload : cover property (inv_pass && i_upload_open);
  c_engine_discard_bank   : cover property (inv_pass && i_bank_pending);
  c_engine_stop_step5     : cover property ((i_step == STEP_OUT) && i_stopped);
  c_engine_abandon        : cover property (i_abandon);

endmodule

bind ino_factor_engine ino_factor_cover u_cover (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_fact_done      (o_fact_done),
    .i_low_count      (o_outcome == ino_factor_pkg::OUTCOME_LOW),
    .i_abort          (o_outcome == ino_factor_pkg::OUTCOME_ABORT),
    .i_chol_pivot_fail(u_chol.pivot_fail),
    .i_chol_range_fail(u_chol.range_fail_r),
    .i_inv_fail       (inv_fail),
    .i_inv_done       (inv_done),
    .i_step           (run_r.step),
    .i_stopped        (run_r.stopped),
    .i_abandon        (abandon),
    .i_host_mode      (i_host_mode),
    .i_upload_open    (i_upload_open),
    .i_bank_pending   (discard_cause[ino_factor_pkg::CAUSE_PENDING])
);
