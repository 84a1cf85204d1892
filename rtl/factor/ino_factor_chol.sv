// ============================================================================
// ino_factor_chol.sv : Cholesky factorization by columns, in place
// ============================================================================

module ino_factor_chol
  import ino_pkg::*;
  import ino_factor_pkg::*;
#(
    parameter  int DET_BANDS  = 64,
    localparam int WORK_WORDS = work_words(DET_BANDS),
    localparam int WORK_AW    = $clog2(WORK_WORDS)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  logic                      i_abort,
    output logic                      o_done,
    // Shared multiplier
    output logic signed [ FMUL_W-1:0] o_mul_a,
    output logic signed [ FMUL_W-1:0] o_mul_b,
    input  logic signed [FPROD_W-1:0] i_mul_p,
    // Work RAM
    output logic                      o_ram_req,
    output logic                      o_ram_we,
    output logic        [WORK_AW-1:0] o_ram_addr,
    output logic        [ WORK_W-1:0] o_ram_wdata,
    input  logic                      i_ram_rvalid,
    input  logic        [ WORK_W-1:0] i_ram_rdata,
    // Row cache
    output logic                      o_cache_we,
    output logic        [        5:0] o_cache_widx,
    output logic        [ WORK_W-1:0] o_cache_wdata,
    output logic        [        5:0] o_cache_ridx,
    input  logic        [ WORK_W-1:0] i_cache_rdata,
    // Pivot or range failure and column exponents
    output logic                      o_fail,
    output logic                      o_range,
    output logic                      o_g_we,
    output logic        [        5:0] o_g_idx,
    output logic signed [    G_W-1:0] o_g_data
);

  // ==========================================================================
  // Build constants
  // ==========================================================================
  localparam int COL_W = $clog2(MAX_DET_BANDS);

  // Schedule lengths
  // The rows of a column start reading so that their first product follows
  // the last Newton product. The drain takes the last row from its read to
  // its write, and its final cycle writes R_j.
  localparam int TERM_LAT = EDAC_RD_LAT + FMUL_LAT + 4;
  localparam int NORM_LAT = 4;
  localparam int NEWTON_PRODUCTS = 6;
  localparam int WAIT_CYCLES = TERM_LAT + NORM_LAT + (NEWTON_PRODUCTS - 1) * (FMUL_LAT + 1)
                               - EDAC_RD_LAT;
  localparam int DRAIN_CYCLES = TERM_LAT + FMUL_LAT + 4;
  localparam int CHOL_CYCLES = fact_chol_cycles(DET_BANDS);

  localparam logic signed [FMUL_W-1:0] AM_SCALE = FMUL_W'(1) <<< AM_FRAC;

  // ==========================================================================
  // Types
  // ==========================================================================
  typedef struct packed {
    logic               valid;
    logic               pivot;
    logic               first;
    logic               last;
    logic               held;   // Lq of the previous column, from the row cache
    logic [COL_W-1:0]   index;  // row cache index
    logic [WORK_AW-1:0] addr;
  } term_tag_t;

  typedef enum logic [1:0] {
    OP_NONE   = 2'd0,
    OP_TERM   = 2'd1,
    OP_NEWTON = 2'd2,
    OP_SCALE  = 2'd3
  } op_e;

  typedef struct packed {
    op_e        op;
    logic       pivot;
    logic       first;
    logic       last;
    logic       over;   // Nm outside the operand range
    logic [2:0] step;
  } mul_tag_t;

  // ==========================================================================
  // Column walk
  // ==========================================================================
  logic               pivot_fail;
  logic               range_fail_r;
  logic               flush;
  logic               read_go;
  logic               held_go;
  logic               ram_read_go;
  logic               write_r_go;
  logic               write_held_go;
  logic               held_valid_r;
  logic               lq_store;
  logic               walk_pivot;
  logic               walk_first;
  logic               walk_last;
  logic [  COL_W-1:0] walk_index;
  logic [WORK_AW-1:0] read_addr;
  logic [WORK_AW-1:0] r_addr;
  logic [  COL_W-1:0] walk_col;
  logic [  COL_W-1:0] lq_row;
  logic               walk_done;

  assign flush = i_abort || pivot_fail || range_fail_r;

  ino_factor_chol_walk #(
      .DET_BANDS   (DET_BANDS),
      .WAIT_CYCLES (WAIT_CYCLES),
      .DRAIN_CYCLES(DRAIN_CYCLES)
  ) u_walk (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (i_start),
      .i_flush   (flush),
      .i_lq_store(lq_store),
      .o_read    (read_go),
      .o_held    (held_go),
      .o_pivot   (walk_pivot),
      .o_first   (walk_first),
      .o_last    (walk_last),
      .o_index   (walk_index),
      .o_addr    (read_addr),
      .o_write_r (write_r_go),
      .o_r_addr  (r_addr),
      .o_col     (walk_col),
      .o_lq_row  (lq_row),
      .o_done    (walk_done)
  );

  assign ram_read_go   = read_go && !held_go;
  assign write_held_go = held_valid_r && !ram_read_go && !write_r_go;

  // ==========================================================================
  // Work RAM requests
  // ==========================================================================
  logic                    ram_req_r;
  logic                    ram_we_r;
  logic      [WORK_AW-1:0] ram_addr_r;
  logic      [ WORK_W-1:0] ram_wdata_r;
  logic      [ WORK_W-1:0] r_j;
  logic      [WORK_AW-1:0] held_addr_r;
  logic      [ WORK_W-1:0] held_data_r;
  term_tag_t               term_tag_r   [EDAC_RD_LAT+1];
  term_tag_t               term_tag_nxt;

  always_comb begin
    term_tag_nxt       = '0;
    term_tag_nxt.valid = read_go && !flush;
    term_tag_nxt.pivot = walk_pivot;
    term_tag_nxt.first = walk_first;
    term_tag_nxt.last  = walk_last;
    term_tag_nxt.held  = held_go;
    term_tag_nxt.index = walk_index;
    term_tag_nxt.addr  = read_addr;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      ram_req_r   <= 1'b0;
      ram_we_r    <= 1'b0;
      ram_addr_r  <= '0;
      ram_wdata_r <= '0;
    end else begin
      ram_req_r   <= ram_read_go || write_r_go || write_held_go;
      ram_we_r    <= write_r_go || write_held_go;
      ram_addr_r  <= '0;
      ram_wdata_r <= '0;
      if (ram_read_go) begin
        ram_addr_r <= read_addr;
      end else if (write_r_go) begin
        ram_addr_r  <= r_addr;
        ram_wdata_r <= r_j;
      end else if (write_held_go) begin
        ram_addr_r  <= held_addr_r;
        ram_wdata_r <= held_data_r;
      end
    end
  end

  assign o_ram_req   = ram_req_r;
  assign o_ram_we    = ram_we_r;
  assign o_ram_addr  = ram_addr_r;
  assign o_ram_wdata = ram_wdata_r;

  // Read tags follow the request to the read data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      for (int n = 0; n <= EDAC_RD_LAT; n++) begin
        term_tag_r[n] <= '0;
      end
    end else begin
      term_tag_r[0] <= term_tag_nxt;
      for (int n = 1; n <= EDAC_RD_LAT; n++) begin
        term_tag_r[n] <= term_tag_r[n-1];
      end
    end
  end

  // ==========================================================================
  // Row cache
  // ==========================================================================
  // The pivot row goes into the cache as it is read, and every later row of
  // the column reads it back in step with its own words. The pivot row's
  // held Lq stays in a register instead, because the rows read their own
  // held Lq from the cache in that cycle. Checked Lq go to the cache at the
  // indices of their rows.
  localparam int CACHE_STAGE = EDAC_RD_LAT - CACHE_LAT - 1;

  logic                     cache_read;
  logic        [ COL_W-1:0] cache_index;
  term_tag_t                data_tag;
  logic                     pivot_store;
  logic                     cache_we_r;
  logic        [       5:0] cache_widx_r;
  logic        [WORK_W-1:0] cache_wdata_r;
  logic        [       5:0] cache_ridx_r;
  logic signed [WORK_W-1:0] lq_value;
  logic                     lq_fits;
  logic                     lq_over;
  logic        [WORK_W-1:0] pivot_held_r;

  assign cache_read  = term_tag_r[CACHE_STAGE].valid
      && (term_tag_r[CACHE_STAGE].held
          || (!term_tag_r[CACHE_STAGE].pivot && !term_tag_r[CACHE_STAGE].last));
  assign cache_index = term_tag_r[CACHE_STAGE].index;
  assign data_tag = term_tag_r[EDAC_RD_LAT];
  assign pivot_store = data_tag.valid && data_tag.pivot && !data_tag.last && !data_tag.held;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      cache_we_r    <= 1'b0;
      cache_widx_r  <= '0;
      cache_wdata_r <= '0;
      cache_ridx_r  <= '0;
    end else begin
      cache_we_r    <= pivot_store || lq_store;
      cache_widx_r  <= '0;
      cache_wdata_r <= '0;
      cache_ridx_r  <= '0;
      if (pivot_store) begin
        cache_widx_r  <= data_tag.index;
        cache_wdata_r <= i_ram_rdata;
      end else if (lq_store) begin
        cache_widx_r  <= lq_row;
        cache_wdata_r <= lq_value;
      end
      if (cache_read) begin
        cache_ridx_r <= cache_index;
      end
    end
  end

  // Held Lq, written back in the next free port cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      held_valid_r <= 1'b0;
    end else if (data_tag.valid && data_tag.held) begin
      held_valid_r <= 1'b1;
    end else if (write_held_go) begin
      held_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (data_tag.valid && data_tag.held) begin
      held_addr_r <= data_tag.addr;
      held_data_r <= i_cache_rdata;
    end
    if (data_tag.valid && data_tag.held && data_tag.pivot) begin
      pivot_held_r <= i_cache_rdata;
    end
  end

  assign o_cache_we    = cache_we_r;
  assign o_cache_widx  = cache_widx_r;
  assign o_cache_wdata = cache_wdata_r;
  assign o_cache_ridx  = cache_ridx_r;

  // ==========================================================================
  // Multiplier operands
  // ==========================================================================
  // Terms: Lq_ik x Lq_jk for k < j, then Am_ij x 2^30
  // Newton: six dependent products from the seed
  // Scale: Nm_ij x R_j in a cycle that no term takes
  logic signed [FMUL_W-1:0] term_a;
  logic signed [FMUL_W-1:0] mul_a_r;
  logic signed [FMUL_W-1:0] mul_b_r;
  logic signed [FMUL_W-1:0] mul_a_nxt;
  logic signed [FMUL_W-1:0] mul_b_nxt;
  mul_tag_t                 mul_tag_r   [FMUL_LAT+1];
  mul_tag_t                 mul_tag_nxt;
  mul_tag_t                 product_tag;
  logic                     newton_go;
  logic signed [FMUL_W-1:0] newton_a;
  logic signed [FMUL_W-1:0] newton_b;
  logic        [       2:0] newton_step;
  logic signed [FMUL_W-1:0] nm;
  logic                     nm_over;
  logic                     nm_valid_r;
  logic                     nm_take;

  assign product_tag = mul_tag_r[FMUL_LAT];
  assign nm_take = nm_valid_r && !data_tag.valid && !newton_go;

  always_comb begin
    mul_a_nxt   = '0;
    mul_b_nxt   = '0;
    mul_tag_nxt = '0;
    term_a      = data_tag.held ? FMUL_W'($signed(i_cache_rdata)) : FMUL_W'($signed(i_ram_rdata));

    if (data_tag.valid) begin
      mul_a_nxt         = term_a;
      mul_tag_nxt.op    = OP_TERM;
      mul_tag_nxt.pivot = data_tag.pivot;
      mul_tag_nxt.first = data_tag.first;
      mul_tag_nxt.last  = data_tag.last;
      if (data_tag.last) begin
        mul_b_nxt = AM_SCALE;
      end else if (data_tag.pivot) begin
        mul_b_nxt = term_a;
      end else if (data_tag.held) begin
        mul_b_nxt = FMUL_W'($signed(pivot_held_r));
      end else begin
        mul_b_nxt = FMUL_W'($signed(i_cache_rdata));
      end
    end else if (newton_go) begin
      mul_a_nxt        = newton_a;
      mul_b_nxt        = newton_b;
      mul_tag_nxt.op   = OP_NEWTON;
      mul_tag_nxt.step = newton_step;
    end else if (nm_take) begin
      mul_a_nxt        = nm;
      mul_b_nxt        = FMUL_W'(r_j);
      mul_tag_nxt.op   = OP_SCALE;
      mul_tag_nxt.over = nm_over;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      mul_a_r <= '0;
      mul_b_r <= '0;
      for (int n = 0; n <= FMUL_LAT; n++) begin
        mul_tag_r[n] <= '0;
      end
    end else begin
      mul_a_r      <= mul_a_nxt;
      mul_b_r      <= mul_b_nxt;
      mul_tag_r[0] <= mul_tag_nxt;
      for (int n = 1; n <= FMUL_LAT; n++) begin
        mul_tag_r[n] <= mul_tag_r[n-1];
      end
    end
  end

  assign o_mul_a = mul_a_r;
  assign o_mul_b = mul_b_r;

  // ==========================================================================
  // Exact sums
  // ==========================================================================
  logic signed [FACC_W-1:0] n_sum;
  logic                     n_go;
  logic                     n_pivot;

  ino_factor_chol_sum u_sum (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_flush  (flush),
      .i_mul_p  (i_mul_p),
      .i_term   (product_tag.op == OP_TERM),
      .i_first  (product_tag.first),
      .i_last   (product_tag.last),
      .i_pivot  (product_tag.pivot),
      .o_n      (n_sum),
      .o_n_valid(n_go),
      .o_n_pivot(n_pivot)
  );

  // ==========================================================================
  // Pivot reciprocal square root and row scale
  // ==========================================================================
  logic signed [G_W-1:0] g;

  ino_factor_chol_recip #(
      .NEWTON_PRODUCTS(NEWTON_PRODUCTS)
  ) u_recip (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (flush),
      .i_n          (n_sum),
      .i_n_valid    (n_go),
      .i_n_pivot    (n_pivot),
      .i_mul_p      (i_mul_p),
      .i_newton     (product_tag.op == OP_NEWTON),
      .i_step       (product_tag.step),
      .o_newton_go  (newton_go),
      .o_newton_a   (newton_a),
      .o_newton_b   (newton_b),
      .o_newton_step(newton_step),
      .o_fail       (pivot_fail),
      .o_g          (g),
      .o_r          (r_j),
      .o_nm         (nm),
      .o_nm_over    (nm_over)
  );

  // ==========================================================================
  // Row scaling
  // ==========================================================================
  // Nm waits for a free multiplier cycle and frees its holder within one
  // row period, before the next row's N arrives.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      nm_valid_r <= 1'b0;
    end else if (n_go && !n_pivot) begin
      nm_valid_r <= 1'b1;
    end else if (nm_take) begin
      nm_valid_r <= 1'b0;
    end
  end

  // Lq = (Nm x R) >> 34 must fit 32 bits, and so must Nm, since an Nm of
  // 2^35 or more gives an Lq of 2^31 or more with R >= 2^30.
  assign lq_value = WORK_W'(i_mul_p >>> PROD_SHIFT);
  assign lq_fits  = fits_signed(FIT_MAX_W'(i_mul_p), FPROD_W, PROD_SHIFT + WORK_W);
  assign lq_over  = product_tag.over || !lq_fits;
  assign lq_store = (product_tag.op == OP_SCALE) && !lq_over;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      range_fail_r <= 1'b0;
    end else begin
      range_fail_r <= (product_tag.op == OP_SCALE) && lq_over;
    end
  end

  // ==========================================================================
  // Column exponent, done and fail
  // ==========================================================================
  logic                  g_we_r;
  logic        [    5:0] g_idx_r;
  logic signed [G_W-1:0] g_data_r;
  logic                  done_r;
  logic                  fail_r;
  logic                  range_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      g_we_r   <= 1'b0;
      g_idx_r  <= '0;
      g_data_r <= '0;
      done_r   <= 1'b0;
    end else begin
      g_we_r   <= write_r_go;
      g_idx_r  <= write_r_go ? walk_col : '0;
      g_data_r <= write_r_go ? g : '0;
      done_r   <= walk_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_r  <= 1'b0;
      range_r <= 1'b0;
    end else begin
      fail_r  <= (pivot_fail || range_fail_r) && !i_abort;
      range_r <= range_fail_r && !i_abort;
    end
  end

  assign o_g_we   = g_we_r;
  assign o_g_idx  = g_idx_r;
  assign o_g_data = g_data_r;
  assign o_done   = done_r;
  assign o_fail   = fail_r;
  assign o_range  = range_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (FPROD_W > FIT_MAX_W) begin : g_fit_wide
    $error("ino_factor_chol: the product wider than fits_signed takes");
  end

`ifndef SYNTHESIS
  logic        run_r;
  logic [31:0] run_cycle_r;
  logic        scale_pending;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r       <= 1'b0;
      run_cycle_r <= '0;
    end else if (i_start && !run_r) begin
      run_r       <= 1'b1;
      run_cycle_r <= 32'd1;
    end else if (run_r) begin
      if (o_done || o_fail || i_abort) begin
        run_r <= 1'b0;
      end
      run_cycle_r <= run_cycle_r + 1'b1;
    end
  end

  always_comb begin
    scale_pending = nm_valid_r || u_sum.resolve_go_r || u_sum.low_go_r || n_go;
    for (int n = 0; n <= FMUL_LAT; n++) begin
      scale_pending |= mul_tag_r[n].op == OP_SCALE;
    end
  end

  initial begin
    assert (DET_BANDS >= 8 && DET_BANDS <= MAX_DET_BANDS && DET_BANDS % 4 == 0)
    else $fatal(1, "ino_factor_chol: DET_BANDS out of range");
    assert (EDAC_RD_LAT > CACHE_LAT)
    else $fatal(1, "ino_factor_chol: the row cache must answer before the work RAM");
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !run_r);

  a_done_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> run_r && (run_cycle_r == 32'(CHOL_CYCLES)));

  a_done_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    run_r && (run_cycle_r == 32'(CHOL_CYCLES)) |-> o_done);

  a_pivot_pipe_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    u_recip.norm_a_go_r || u_recip.norm_b_go_r || u_recip.norm_c_go_r || u_recip.seed_go_r
        |-> run_r);

  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !run_r |-> !o_ram_req && !o_ram_we && (o_ram_addr == '0) && (o_ram_wdata == '0)
        && !o_cache_we && (o_cache_widx == '0) && (o_cache_wdata == '0) && (o_cache_ridx == '0)
        && (o_mul_a == '0) && (o_mul_b == '0) && !o_g_we && (o_g_idx == '0) && (o_g_data == '0));

  a_read_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    data_tag.valid && !data_tag.held |-> i_ram_rvalid);

  a_multiplier_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(data_tag.valid && newton_go));

  a_nm_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    n_go && !n_pivot |-> !nm_valid_r || nm_take);

  a_held_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    data_tag.valid && data_tag.held |-> !held_valid_r || write_held_go);

  // Every Lq of the column is checked, and every held Lq of the column
  // before it written, by the time R_j is written.
  a_column_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_r_go |-> !scale_pending && !held_valid_r);

  // Column j's Lq are all checked before the pivot of column j + 1 is read
  a_one_failure :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pivot_fail && range_fail_r));

  a_one_cache_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pivot_store && lq_store));

  a_lq_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lq_store |-> lq_row > walk_col && int'(lq_row) < DET_BANDS);
`endif

endmodule
