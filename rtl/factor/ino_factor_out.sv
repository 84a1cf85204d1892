// ============================================================================
// ino_factor_out.sv : W scaling, normalization and bank writes
// ============================================================================

module ino_factor_out
  import ino_pkg::*;
  import ino_factor_pkg::*;
#(
    parameter  int DET_BANDS = 64,
    localparam int T         = tri_entries(DET_BANDS),
    localparam int WORK_AW   = $clog2(work_words(DET_BANDS)),
    localparam int W_AW      = $clog2(w_words(DET_BANDS))
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_start,
    input  logic                                     i_abort,
    output logic                                     o_done,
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
    // run values
    input  logic        [             31:0]          i_n,
    input  logic signed [       FEXP_W-1:0]          i_e,
    input  logic signed [          G_W-1:0]          i_gmin,
    input  logic        [MAX_DET_BANDS-1:0][G_W-1:0] i_g,
    input  logic        [       WORK_W-1:0]          i_max,
    // coefficient bank
    output logic                                     o_fact_wr,
    output logic        [         W_AW-1:0]          o_fact_w_addr,
    output logic        [     W_WORD_W-1:0]          o_fact_w_data,
    output logic                                     o_fact_mu_wr,
    output logic        [              5:0]          o_fact_mu_addr,
    output logic        [         MU_W-1:0]          o_fact_mu_data,
    output logic signed [         WE_W-1:0]          o_exp
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int READS = T + DET_BANDS;
  localparam int OUT_CYCLES = fact_out_cycles(DET_BANDS);
  localparam int COUNT_W = $clog2(OUT_CYCLES + 1);
  localparam int READ_W = $clog2(READS + 1);
  localparam int SCALE_W = 64;
  localparam int GROUPS = SCALE_W / 8;
  localparam int LEN_W = $clog2(SCALE_W + 1);
  localparam int SH_W = 6;
  localparam int COL_SH_W = G_W;
  localparam int TOTAL_SH_W = 7;
  localparam int KEEP_W = WM_W + 7;

  // Pipeline stages, counted from the RAM slot
  localparam int ST_DATA = EDAC_RD_LAT;
  localparam int ST_MUL = ST_DATA + 1;
  localparam int ST_COARSE = ST_MUL + FMUL_LAT + 1;
  localparam int ST_FINE = ST_COARSE + 1;

  // Scale pipeline, counted from i_start: n x M, bit length, shift, exponent
  localparam int SC_GROUP = 1 + FMUL_LAT + 1;
  localparam int SC_SHIFT = SC_GROUP + 1;
  localparam int SC_EXP = SC_SHIFT + 1;

  // The first W read is in cycle 2
  localparam int FIRST_COARSE = 2 + ST_COARSE;

  // ==========================================================================
  // Types
  // ==========================================================================
  typedef struct packed {
    logic       word;   // Wq read
    logic       mean;   // mu read
    logic [1:0] entry;  // entry of the bank word
    logic       last;   // last entry of the bank word
    logic [5:0] col;    // column of Wq, band of mu
  } token_t;

  typedef struct packed {
    logic                  valid;
    logic [1:0]            entry;
    logic                  last;
    logic [TOTAL_SH_W-1:0] shift;  // g_j - gmin, then sh + g_j - gmin
  } mul_token_t;

  // ==========================================================================
  // Run control and reads
  // ==========================================================================
  logic                 run_r;
  logic   [COUNT_W-1:0] count_r;
  logic   [ READ_W-1:0] read_r;
  logic   [        5:0] read_row_r;
  logic   [        5:0] read_col_r;
  logic                 start;
  logic                 issue;
  logic                 flush;
  logic                 done_now;
  token_t               gen_tok;

  // An abort in the cycle of the start wins
  assign start    = i_start && !i_abort;
  assign issue    = run_r && int'(read_r) < READS;
  assign done_now = run_r && int'(count_r) == OUT_CYCLES - 1;
  assign flush    = i_abort || done_now;

  always_comb begin
    gen_tok = '0;
    if (issue) begin
      gen_tok.word  = int'(read_r) < T;
      gen_tok.mean  = int'(read_r) >= T;
      gen_tok.entry = read_r[1:0];
      gen_tok.last  = read_r[1:0] == 2'd3 || int'(read_r) == T - 1;
      gen_tok.col   = gen_tok.word ? read_col_r : 6'(read_r - READ_W'(T));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r      <= 1'b0;
      count_r    <= '0;
      read_r     <= '0;
      read_row_r <= '0;
      read_col_r <= '0;
    end else if (start) begin
      run_r      <= 1'b1;
      count_r    <= COUNT_W'(1);
      read_r     <= '0;
      read_row_r <= '0;
      read_col_r <= '0;
    end else if (flush) begin
      run_r      <= 1'b0;
      count_r    <= '0;
      read_r     <= '0;
      read_row_r <= '0;
      read_col_r <= '0;
    end else if (run_r) begin
      count_r <= count_r + 1'b1;
      if (issue) begin
        read_r <= read_r + 1'b1;
        if (read_col_r == read_row_r) begin
          read_row_r <= read_row_r + 1'b1;
          read_col_r <= '0;
        end else begin
          read_col_r <= read_col_r + 1'b1;
        end
      end
    end
  end

  // W then mu are contiguous from word T
  token_t tok_r[ST_DATA+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ram_req  <= 1'b0;
      o_ram_addr <= '0;
      o_done     <= 1'b0;
      for (int s = 0; s <= ST_DATA; s++) begin
        tok_r[s] <= '0;
      end
    end else begin
      o_ram_req  <= issue && !flush;
      o_ram_addr <= (issue && !flush) ? WORK_AW'(T) + WORK_AW'(read_r) : '0;
      o_done     <= done_now && !i_abort;
      tok_r[0]   <= flush ? '0 : gen_tok;
      for (int s = 1; s <= ST_DATA; s++) begin
        tok_r[s] <= flush ? '0 : tok_r[s-1];
      end
    end
  end

  assign o_ram_we      = 1'b0;
  assign o_ram_wdata   = '0;
  assign o_cache_we    = 1'b0;
  assign o_cache_widx  = '0;
  assign o_cache_wdata = '0;
  assign o_cache_ridx  = '0;

  // ==========================================================================
  // Operands: n x M at the start, then n x Wq
  // ==========================================================================
  token_t                tok_data;
  mul_token_t            mtok_r   [ST_MUL:ST_FINE];
  logic       [SH_W-1:0] sh_r;

  assign tok_data = tok_r[ST_DATA];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_mul_a        <= '0;
      o_mul_b        <= '0;
      o_fact_mu_wr   <= 1'b0;
      o_fact_mu_addr <= '0;
      o_fact_mu_data <= '0;
      for (int s = ST_MUL; s <= ST_FINE; s++) begin
        mtok_r[s] <= '0;
      end
    end else begin
      o_mul_a        <= '0;
      o_mul_b        <= '0;
      o_fact_mu_wr   <= 1'b0;
      o_fact_mu_addr <= '0;
      o_fact_mu_data <= '0;
      mtok_r[ST_MUL] <= '0;
      if (start) begin
        o_mul_a <= FMUL_W'(i_n);
        o_mul_b <= FMUL_W'(i_max);
      end else if (!flush && tok_data.word) begin
        o_mul_a              <= FMUL_W'(i_n);
        o_mul_b              <= FMUL_W'($signed(i_ram_rdata));
        mtok_r[ST_MUL].valid <= 1'b1;
        mtok_r[ST_MUL].entry <= tok_data.entry;
        mtok_r[ST_MUL].last  <= tok_data.last;
        mtok_r[ST_MUL].shift <= TOTAL_SH_W'(COL_SH_W'(i_g[tok_data.col]) - COL_SH_W'(i_gmin));
      end else if (!flush && tok_data.mean) begin
        o_fact_mu_wr   <= 1'b1;
        o_fact_mu_addr <= tok_data.col;
        o_fact_mu_data <= i_ram_rdata;
      end
      for (int s = ST_MUL + 1; s <= ST_FINE; s++) begin
        mtok_r[s] <= flush ? '0 : mtok_r[s-1];
      end
      if (!flush) begin
        mtok_r[ST_COARSE].shift <= mtok_r[ST_COARSE-1].shift + TOTAL_SH_W'(sh_r);
      end
    end
  end

  logic signed [FPROD_W-1:0] product_r;

  always_ff @(posedge i_clk) begin
    product_r <= i_mul_p;
  end

  // ==========================================================================
  // sh = max(0, bitlen(n x M) - 23) and ew = sh - e/2 - F
  // ==========================================================================
  logic        [  SC_EXP:1]      scale_r;
  logic        [GROUPS-1:0]      group_any_r;
  logic        [GROUPS-1:0][3:0] group_len_r;
  logic        [ LEN_W-1:0]      length;
  logic signed [  WE_W-1:0]      exp_calc;

  function automatic logic [3:0] byte_length(input logic [7:0] value);
    logic [3:0] len;
    len = '0;
    for (int b = 0; b < 8; b++) begin
      if (value[b]) begin
        len = 4'(b + 1);
      end
    end
    return len;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scale_r <= '0;
    end else begin
      scale_r <= i_abort ? '0 : {scale_r[SC_EXP-1:1], start};
    end
  end

  always_ff @(posedge i_clk) begin
    if (scale_r[SC_GROUP]) begin
      for (int g = 0; g < GROUPS; g++) begin
        group_any_r[g] <= |product_r[8*g+:8];
        group_len_r[g] <= byte_length(product_r[8*g+:8]);
      end
    end
  end

  always_comb begin
    length = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (group_any_r[g]) begin
        length = LEN_W'(8 * g) + LEN_W'(group_len_r[g]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (scale_r[SC_SHIFT]) begin
      sh_r <= (length > LEN_W'(WM_W - 1)) ? SH_W'(length - LEN_W'(WM_W - 1)) : '0;
    end
  end

  // Wraps to the bank exponent width, which holds every reachable ew
  assign exp_calc = WE_W'(sh_r) - WE_W'(i_e >>> 1) - WE_W'(i_gmin) - WE_W'(F_BIAS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_exp <= '0;
    end else if (scale_r[SC_EXP]) begin
      o_exp <= exp_calc;
    end
  end

  // ==========================================================================
  // wm = (n x Wq) >> (sh + g_j - gmin), coarse then fine, and bank words
  // ==========================================================================
  logic signed [ KEEP_W-1:0]           coarse_r;
  logic signed [ KEEP_W-1:0]           fine;
  logic        [   WM_W-1:0]           mantissa;
  logic        [        3:0][WM_W-1:0] pack_r;
  logic        [        3:0][WM_W-1:0] packed_word;
  logic        [   W_AW-1:0]           word_r;
  logic signed [FPROD_W-1:0]           coarse_full;

  always_comb begin
    coarse_full = product_r >>> {mtok_r[ST_COARSE].shift[TOTAL_SH_W-1:3], 3'b000};
    fine = coarse_r >>> mtok_r[ST_FINE].shift[2:0];
    mantissa = fine[WM_W-1:0];
    packed_word = pack_r;
    packed_word[mtok_r[ST_FINE].entry] = mantissa;
  end

  always_ff @(posedge i_clk) begin
    if (mtok_r[ST_COARSE].valid) begin
      coarse_r <= coarse_full[KEEP_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_fact_wr     <= 1'b0;
      o_fact_w_addr <= '0;
      o_fact_w_data <= '0;
      pack_r        <= '0;
      word_r        <= '0;
    end else begin
      o_fact_wr     <= 1'b0;
      o_fact_w_addr <= '0;
      o_fact_w_data <= '0;
      if (start || flush) begin
        pack_r <= '0;
        word_r <= '0;
      end else if (mtok_r[ST_FINE].valid) begin
        if (mtok_r[ST_FINE].last) begin
          o_fact_wr     <= 1'b1;
          o_fact_w_addr <= word_r;
          o_fact_w_data <= packed_word;
          pack_r        <= '0;
          word_r        <= word_r + 1'b1;
        end else begin
          pack_r <= packed_word;
        end
      end
    end
  end

  // Read data validity and the row cache are not needed by this step
  logic unused_inputs;

  assign unused_inputs = i_ram_rvalid ^ (^i_cache_rdata) ^ (^coarse_full[FPROD_W-1:KEEP_W]);

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (DET_BANDS < 8 || DET_BANDS > MAX_DET_BANDS || DET_BANDS % 4 != 0) begin : g_bands_bad
    $error("ino_factor_out: DET_BANDS outside 8 to 64 or not a multiple of 4");
  end

  if (FIRST_COARSE <= SC_SHIFT + 1) begin : g_shift_late
    $error("ino_factor_out: first product arrives before the output shift");
  end

`ifndef SYNTHESIS
  int unsigned cycle_r;

  always_ff @(posedge i_clk) begin
    cycle_r <= i_start ? 0 : cycle_r + 1;
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !run_r);

  a_done_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> cycle_r + 1 == OUT_CYCLES);

  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && !run_r && !i_start
    |=> !o_ram_req && o_ram_addr == '0 && o_mul_a == '0 && o_mul_b == '0 && !o_fact_wr
        && !o_fact_mu_wr);

  a_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fact_wr |-> int'(o_fact_w_addr) < w_words(
      DET_BANDS
  ));

  a_mean_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fact_mu_wr |-> int'(o_fact_mu_addr) < DET_BANDS);

  // |Wq| <= M, so every mantissa fits in 24 bits
  logic mantissa_fits;

  assign mantissa_fits = fits_signed(FIT_MAX_W'(fine), KEEP_W, WM_W);

  a_mantissa_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mtok_r[ST_FINE].valid |-> mantissa_fits);

  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    scale_r[SC_EXP] |-> int'(sh_r) <= SCALE_W - WM_W + 1);
`endif

endmodule
