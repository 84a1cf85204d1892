// ============================================================================
// ino_factor_inv.sv : triangular inversion W = L^-1 and largest |Wq|
// ============================================================================

module ino_factor_inv
  import ino_pkg::*;
  import ino_factor_pkg::*;
#(
    parameter  int DET_BANDS  = 64,
    localparam int T          = tri_entries(DET_BANDS),
    localparam int WORK_WORDS = work_words(DET_BANDS),
    localparam int WORK_AW    = $clog2(WORK_WORDS)
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_start,
    input  logic                                     i_abort,
    output logic                                     o_done,
    output logic                                     o_fail,
    // shared multiplier
    output logic signed [       FMUL_W-1:0]          o_mul_a,
    output logic signed [       FMUL_W-1:0]          o_mul_b,
    input  logic signed [      FPROD_W-1:0]          i_mul_p,
    // work RAM
    output logic                                     o_ram_req,
    output logic                                     o_ram_we,
    output logic        [      WORK_AW-1:0]          o_ram_addr,
    output logic        [       WORK_W-1:0]          o_ram_wdata,
    input  logic                                     i_ram_rvalid,
    input  logic        [       WORK_W-1:0]          i_ram_rdata,
    // row cache
    output logic                                     o_cache_we,
    output logic        [              5:0]          o_cache_widx,
    output logic        [       WORK_W-1:0]          o_cache_wdata,
    output logic        [              5:0]          o_cache_ridx,
    input  logic        [       WORK_W-1:0]          i_cache_rdata,
    // column exponents and result
    input  logic        [MAX_DET_BANDS-1:0][G_W-1:0] i_g,
    input  logic signed [          G_W-1:0]          i_gmin,
    output logic        [       WORK_W-1:0]          o_max
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int INV_CYCLES = fact_inv_cycles(DET_BANDS);

  // ==========================================================================
  // Slot schedule, work RAM slots and diagonal
  // ==========================================================================
  logic                                  run;
  logic                                  run_end;
  logic                                  flush;
  logic                                  fail_now;
  inv_token_t                            tok_data;
  logic       [        1:0]              hold_valid;
  logic       [        1:0][ WORK_W-1:0] hold_value;
  logic       [        1:0][WORK_AW-1:0] hold_addr;
  logic       [        1:0]              hold_take;
  logic                                  row_start;
  logic                                  row_odd;
  logic       [    G_W-1:0]              row_shift;
  logic       [WORK_AW-1:0]              row_wbase;
  logic       [        1:0][ WORK_W-1:0] ctx_root;
  logic                                  diag_valid;
  logic       [   WORK_W:0]              diag_scaled;

  ino_factor_inv_slots #(
      .DET_BANDS(DET_BANDS)
  ) u_slots (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i_start),
      .i_abort      (i_abort),
      .i_fail       (fail_now),
      .o_run        (run),
      .o_end        (run_end),
      .o_flush      (flush),
      .o_done       (o_done),
      .o_fail       (o_fail),
      .o_ram_req    (o_ram_req),
      .o_ram_we     (o_ram_we),
      .o_ram_addr   (o_ram_addr),
      .o_ram_wdata  (o_ram_wdata),
      .i_ram_rdata  (i_ram_rdata),
      .o_cache_ridx (o_cache_ridx),
      .o_tok        (tok_data),
      .i_hold_valid (hold_valid),
      .i_hold_value (hold_value),
      .i_hold_addr  (hold_addr),
      .o_hold_take  (hold_take),
      .i_g          (i_g),
      .i_gmin       (i_gmin),
      .o_row_start  (row_start),
      .o_row_odd    (row_odd),
      .o_row_shift  (row_shift),
      .o_row_wbase  (row_wbase),
      .o_ctx_root   (ctx_root),
      .o_diag_valid (diag_valid),
      .o_diag_scaled(diag_scaled)
  );

  // ==========================================================================
  // Operands: Wq_kj x Lq_ik, or Qm x R_i at a hole
  // ==========================================================================
  logic           [       3:0] bank_valid;
  inv_qm_t        [       3:0] bank;
  logic           [       3:0] bank_take;
  logic           [       1:0] bank_sel;
  logic signed    [FMUL_W-1:0] operand_a;
  logic signed    [FMUL_W-1:0] operand_b;
  inv_mul_token_t              mtok_in;
  logic                        cache_we_nxt;

  always_comb begin
    bank_sel     = {~tok_data.pair, tok_data.entry};
    operand_a    = '0;
    operand_b    = '0;
    mtok_in      = '0;
    bank_take    = '0;
    cache_we_nxt = 1'b0;

    unique case (tok_data.kind)
      TOK_PROD: begin
        operand_a       = FMUL_W'($signed(i_ram_rdata));
        operand_b       = FMUL_W'($signed(i_cache_rdata));
        mtok_in.prod    = 1'b1;
        mtok_in.first   = tok_data.first;
        mtok_in.last    = tok_data.last;
        mtok_in.entry   = tok_data.entry;
        mtok_in.pair    = tok_data.pair;
        mtok_in.row_odd = tok_data.row_odd;
        mtok_in.col     = tok_data.col;
      end
      TOK_HOLE: begin
        if (bank_valid[bank_sel]) begin
          operand_a           = bank[bank_sel].qm;
          operand_b           = FMUL_W'(ctx_root[bank[bank_sel].row_odd]);
          mtok_in.scale       = 1'b1;
          mtok_in.entry       = tok_data.entry;
          mtok_in.row_odd     = bank[bank_sel].row_odd;
          mtok_in.over        = bank[bank_sel].over;
          mtok_in.col         = bank[bank_sel].col;
          bank_take[bank_sel] = 1'b1;
        end
      end
      TOK_LQ: begin
        cache_we_nxt = 1'b1;
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_mul_a       <= '0;
      o_mul_b       <= '0;
      o_cache_we    <= 1'b0;
      o_cache_widx  <= '0;
      o_cache_wdata <= '0;
    end else if (flush) begin
      o_mul_a       <= '0;
      o_mul_b       <= '0;
      o_cache_we    <= 1'b0;
      o_cache_widx  <= '0;
      o_cache_wdata <= '0;
    end else begin
      o_mul_a       <= operand_a;
      o_mul_b       <= operand_b;
      o_cache_we    <= cache_we_nxt;
      o_cache_widx  <= cache_we_nxt ? tok_data.idx : '0;
      o_cache_wdata <= cache_we_nxt ? i_ram_rdata : '0;
    end
  end

  // ==========================================================================
  // Product sums, Qm banks, Wq and the largest |Wq|
  // ==========================================================================
  ino_factor_inv_prod #(
      .DET_BANDS(DET_BANDS)
  ) u_prod (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i_start),
      .i_flush      (flush),
      .i_tok        (mtok_in),
      .i_mul_p      (i_mul_p),
      .i_row_start  (row_start),
      .i_row_odd    (row_odd),
      .i_row_shift  (row_shift),
      .i_row_wbase  (row_wbase),
      .i_g          (i_g),
      .i_gmin       (i_gmin),
      .o_bank_valid (bank_valid),
      .o_bank       (bank),
      .i_bank_take  (bank_take),
      .o_hold_valid (hold_valid),
      .o_hold_value (hold_value),
      .o_hold_addr  (hold_addr),
      .i_hold_take  (hold_take),
      .o_fail       (fail_now),
      .i_diag_valid (diag_valid),
      .i_diag_scaled(diag_scaled),
      .o_max        (o_max)
  );

  // Read data validity follows the fixed schedule
  logic unused_rvalid;

  assign unused_rvalid = i_ram_rvalid;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (DET_BANDS < 8 || DET_BANDS > MAX_DET_BANDS || DET_BANDS % 4 != 0) begin : g_bands_bad
    $error("ino_factor_inv: DET_BANDS outside 8 to 64 or not a multiple of 4");
  end

`ifndef SYNTHESIS
  int unsigned                  cycle_r;
  logic        [WORK_WORDS-1:0] written_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      cycle_r   <= 0;
      written_r <= '0;
    end else begin
      cycle_r <= cycle_r + 1;
      if (o_ram_req && o_ram_we) begin
        written_r[o_ram_addr] <= 1'b1;
      end
    end
  end

  a_one_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_done && o_fail));

  a_done_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> cycle_r + 1 == INV_CYCLES);

  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !run |-> !o_ram_req && !o_ram_we && o_ram_addr == '0 && o_ram_wdata == '0
             && o_mul_a == '0 && o_mul_b == '0 && !o_cache_we && o_cache_widx == '0
             && o_cache_wdata == '0 && o_cache_ridx == '0);

  a_address_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ram_req |-> int'(o_ram_addr) < 2 * T);

  a_write_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ram_req && o_ram_we |-> int'(o_ram_addr) >= T);

  // A product read of W follows the write of that word
  a_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ram_req && !o_ram_we && int'(o_ram_addr) >= T |-> written_r[o_ram_addr]);

  a_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    run_end |-> bank_valid == '0 && hold_valid == '0);

  a_one_product :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(mtok_in.prod && mtok_in.scale));
`endif

endmodule
