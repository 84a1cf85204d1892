// ============================================================================
// ino_transposer_tb.sv : transposer with sequencer and mean responder
// ============================================================================

module ino_transposer_tb
  import ino_pkg::*;
#(
  parameter int PIXELS    = 16,
  parameter int DET_BANDS = 8,
  parameter int LANES     = 4,
  // Derived, not for override
  parameter int ADDR_W    = $clog2(DET_BANDS * PIXELS / 4)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Ingest stand-in
  input logic              i_tp_wr,
  input logic              i_tp_wr_bank,
  input logic [ADDR_W-1:0] i_tp_wr_addr,
  input logic [  TP_W-1:0] i_tp_wr_data,
  input logic              i_line_acc,
  input logic              i_line_bank,
  input logic [       5:0] i_bad_band,

  // Schedule view
  output logic o_gap_ok,
  output logic o_run,
  output logic o_line_start,

  // Mean reads
  output logic       o_mu_rd,
  output logic [5:0] o_mu_addr,

  // Feed
  output logic                        o_feed_valid,
  output logic [        5:0]          o_feed_band,
  output logic                        o_feed_first,
  output logic                        o_feed_last,
  output logic [  LANES-1:0][X_W-1:0] o_feed_x,
  output logic [   MU_W-1:0]          o_feed_mu,
  output logic                        o_feed_mu_ok,
  output logic [3*LANES-1:0]          o_feed_stat,
  output logic [  LANES-1:0]          o_feed_pix,
  output logic [        1:0]          o_evt_valid,
  output logic [        1:0]          o_evt_dbl
);

  sched_t                  sched;
  seq_ctx_t                ctx;
  line_ctx_t               line_ctx;
  logic        [ MU_W-1:0] mu_rdata_r[EDAC_RD_LAT];
  logic                    mu_ok_r   [EDAC_RD_LAT];
  pix_status_t [LANES-1:0] feed_stat;
  edac_evt_t   [      1:0] evt;

  assign line_ctx = '0;

  ino_sequencer #(
    .PIXELS       (PIXELS),
    .DET_BANDS    (DET_BANDS),
    .LANES        (LANES),
    .BLOCK_LINES  (2),
    .WINDOW_BLOCKS(2),
    .SEGMENTS     (1)
  ) u_sequencer (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_line_acc       (i_line_acc),
    .i_line_ctx       (line_ctx),
    .o_gap_ok         (o_gap_ok),
    .i_seg_restart_req(1'b0),
    .i_seg_restart_seg('0),
    .o_sched          (sched),
    .o_ctx            (ctx),
    .o_seg            (),
    .o_line_period    (),
    .o_busy_cycles    (),
    .o_line_done      ()
  );

  ino_transposer #(
    .PIXELS   (PIXELS),
    .DET_BANDS(DET_BANDS),
    .LANES    (LANES)
  ) u_transposer (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_tp_wr     (i_tp_wr),
    .i_tp_wr_bank(i_tp_wr_bank),
    .i_tp_wr_addr(i_tp_wr_addr),
    .i_tp_wr_data(i_tp_wr_data),
    .i_line_acc  (i_line_acc),
    .i_line_bank (i_line_bank),
    .i_sched     (sched),
    .o_mu_rd     (o_mu_rd),
    .o_mu_addr   (o_mu_addr),
    .i_mu_rdata  (mu_rdata_r[EDAC_RD_LAT-1]),
    .i_mu_ok     (mu_ok_r[EDAC_RD_LAT-1]),
    .o_feed_valid(o_feed_valid),
    .o_feed_band (o_feed_band),
    .o_feed_first(o_feed_first),
    .o_feed_last (o_feed_last),
    .o_feed_x    (o_feed_x),
    .o_feed_mu   (o_feed_mu),
    .o_feed_mu_ok(o_feed_mu_ok),
    .o_feed_stat (feed_stat),
    .o_feed_pix  (o_feed_pix),
    .o_evt       (evt)
  );

  // Mean responder: mu[b] = (b + 1) * 2^16 xor b * 0x1357, garbage when idle
  always_ff @(posedge i_clk) begin
    mu_rdata_r[0] <= o_mu_rd ? (MU_W'(o_mu_addr + 1) << 16) ^ (MU_W'(o_mu_addr) * 32'h1357)
                             : 32'hDEAD_BEEF;
    mu_ok_r[0] <= o_mu_rd && (o_mu_addr != i_bad_band);
    for (int s = 1; s < EDAC_RD_LAT; s++) begin
      mu_rdata_r[s] <= mu_rdata_r[s-1];
      mu_ok_r[s]    <= mu_ok_r[s-1];
    end
  end

  assign o_run        = sched.run;
  assign o_line_start = sched.line_start;
  assign o_feed_stat  = feed_stat;
  assign o_evt_valid  = {evt[1].valid, evt[0].valid};
  assign o_evt_dbl    = {evt[1].dbl, evt[0].dbl};

endmodule
