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
  localparam int ROW_W = $clog2(MAX_DET_BANDS + 1);
  localparam int IDX_W = $clog2(MAX_DET_BANDS);
  localparam int GROUP_W = IDX_W - 1;
  localparam int STEP_W = 7;
  localparam int SEG_W = 12;
  localparam int SEGS = FACC_W / SEG_W;
  localparam int EXP_W = G_W;
  localparam int DIAG_SH_W = G_W + 2;

  // Qm = Qv >> (g + 11) is taken as (Qv << PAD) >> (g + 2^(G_W-1)), so the
  // shift is never negative for any g the port can carry
  localparam int PAD_W = (1 << (G_W - 1)) - NM_BIAS;
  localparam int QEXT_W = FACC_W + PAD_W;

  // Schedule. A hole pair is two slots without a product read. Each one
  // starts Qm x R for the group before it and writes the Wq of the group
  // before that, so hole pairs are at least GROUP_MIN slots apart.
  localparam int GROUP_MIN = FMUL_LAT + 6;
  localparam int HOLE_FIRST = GROUP_MIN - 2;
  localparam int HOLE_SECOND = HOLE_FIRST + GROUP_MIN;
  localparam int LOAD_MIN = HOLE_SECOND + 2;
  localparam int LOAD_EXTRA = 6;
  localparam int DIAG_SLOT = EDAC_RD_LAT + 3;
  localparam int DONE_SLOT = HOLE_FIRST + FMUL_LAT + 9;
  localparam int INV_CYCLES = fact_inv_cycles(DET_BANDS);

  // Pipeline stages, counted from the RAM slot. Products of the sum go
  // through the accumulator, two resolve stages, coarse and fine shift.
  // Products Qm x R go through the hold, magnitude and largest-value stages.
  localparam int ST_IDX = EDAC_RD_LAT - CACHE_LAT;
  localparam int ST_DATA = EDAC_RD_LAT;
  localparam int ST_MUL = ST_DATA + 1;
  localparam int ST_SUM0 = ST_MUL + FMUL_LAT + 1;
  localparam int ST_SUM1 = ST_SUM0 + 1;
  localparam int ST_SUM2 = ST_SUM1 + 1;
  localparam int ST_COARSE = ST_SUM2 + 1;
  localparam int ST_FINE = ST_COARSE + 1;
  localparam int ST_HOLD = ST_SUM0;
  localparam int ST_MAG = ST_HOLD + 1;
  localparam int ST_MAX = ST_MAG + 1;

  // ==========================================================================
  // Types
  // ==========================================================================
  typedef enum logic [1:0] {
    PH_IDLE  = 2'd0,
    PH_LOAD  = 2'd1,
    PH_GROUP = 2'd2
  } phase_e;

  typedef enum logic [2:0] {
    TOK_NONE = 3'd0,
    TOK_PROD = 3'd1,
    TOK_LQ   = 3'd2,
    TOK_ROOT = 3'd3,
    TOK_HOLE = 3'd4
  } tok_kind_e;

  typedef struct packed {
    tok_kind_e        kind;
    logic             first;
    logic             last;
    logic             entry;
    logic             pair;
    logic             row_odd;
    logic [IDX_W-1:0] col;
    logic [IDX_W-1:0] idx;
  } token_t;

  typedef struct packed {
    logic             prod;
    logic             scale;
    logic             first;
    logic             last;
    logic             entry;
    logic             pair;
    logic             row_odd;
    logic             over;
    logic [IDX_W-1:0] col;
  } mul_token_t;

  // ==========================================================================
  // Slot generator state
  // ==========================================================================
  phase_e                                   phase_r;
  phase_e                                   phase_nxt;
  logic                                     run_r;
  logic                                     run_nxt;
  logic        [    ROW_W-1:0]              row_r;
  logic        [    ROW_W-1:0]              row_nxt;
  logic        [   STEP_W-1:0]              slot_r;
  logic        [   STEP_W-1:0]              slot_nxt;
  logic        [    IDX_W-1:0]              loads_r;
  logic        [    IDX_W-1:0]              loads_nxt;
  logic        [  WORK_AW-1:0]              row_base_r;
  logic        [  WORK_AW-1:0]              row_base_nxt;
  logic        [  GROUP_W-1:0]              group_r;
  logic        [  GROUP_W-1:0]              group_nxt;
  logic        [   STEP_W-1:0]              group_len_r;
  logic        [   STEP_W-1:0]              group_len_nxt;
  logic                                     reading_r;
  logic                                     reading_nxt;
  logic                                     second_r;
  logic                                     second_nxt;
  logic        [    IDX_W-1:0]              col_r;
  logic        [    IDX_W-1:0]              col_nxt;
  logic        [    IDX_W-1:0]              idx_r;
  logic        [    IDX_W-1:0]              idx_nxt;
  logic        [  WORK_AW-1:0]              addr_r;
  logic        [  WORK_AW-1:0]              addr_nxt;
  logic        [  WORK_AW-1:0]              diag_a_r;
  logic        [  WORK_AW-1:0]              diag_a_nxt;
  logic        [  WORK_AW-1:0]              diag_b_r;
  logic        [  WORK_AW-1:0]              diag_b_nxt;
  logic        [  WORK_AW-1:0]              diag_row_r;
  logic        [  WORK_AW-1:0]              diag_row_nxt;
  logic                                     pair_r;
  logic                                     pair_nxt;

  // Generator outputs
  logic                                     gen_req;
  logic                                     gen_we;
  logic        [  WORK_AW-1:0]              gen_addr;
  logic        [   WORK_W-1:0]              gen_wdata;
  token_t                                   gen_tok;
  logic                                     gen_done;
  logic                                     row_start;
  logic        [          1:0]              hold_take;

  // Shared with the pipeline
  logic                                     kill;
  logic                                     flush;
  logic                                     fail_now;
  logic        [          1:0]              hold_valid_r;
  logic        [          1:0][ WORK_W-1:0] hold_value_r;
  logic        [          1:0][WORK_AW-1:0] hold_addr_r;
  logic        [   WORK_W-1:0]              diag_value_r;

  // Row context, one per row parity, so the tail of a row can still use its
  // own R and shift while the next row loads
  logic        [          1:0][ WORK_W-1:0] ctx_root_r;
  logic        [          1:0][  EXP_W-1:0] ctx_shift_r;
  logic        [          1:0][WORK_AW-1:0] ctx_wbase_r;
  logic        [DIAG_SH_W-1:0]              diag_shift_r;

  // ==========================================================================
  // Slot generator
  // ==========================================================================
  logic                                     row_live;
  logic        [   STEP_W-1:0]              load_last;
  logic                                     pair_group;
  logic                                     last_group;
  logic        [    ROW_W-1:0]              group_twice;
  logic                                     hole;
  logic                                     hole_entry;
  logic                                     load_hole;
  logic        [    ROW_W-1:0]              row_next;
  logic signed [      G_W-1:0]              row_g;

  function automatic logic [STEP_W-1:0] group_length(input logic [ROW_W-1:0] row,
                                                     input logic [GROUP_W-1:0] group);
    int reads;
    if (2 * int'(group) + 2 <= int'(row)) begin
      reads = int'(row) + 1;
    end else begin
      reads = int'(row) - int'(group);
    end
    return STEP_W'(max2(reads + 2, GROUP_MIN));
  endfunction

  assign row_live = row_r != ROW_W'(DET_BANDS);
  assign load_last = STEP_W'(max2(LOAD_MIN, int'(row_r) + LOAD_EXTRA) - 1);
  assign group_twice = ROW_W'(group_r) << 1;
  assign pair_group = group_twice + ROW_W'(2) <= row_r;
  assign last_group = group_twice + ROW_W'(2) >= row_r;
  assign row_next = row_r + 1'b1;
  assign row_g = i_g[row_r[IDX_W-1:0]];

  assign load_hole = slot_r == STEP_W'(HOLE_FIRST) || slot_r == STEP_W'(HOLE_FIRST + 1)
                     || slot_r == STEP_W'(HOLE_SECOND) || slot_r == STEP_W'(HOLE_SECOND + 1);

  always_comb begin
    phase_nxt     = phase_r;
    run_nxt       = run_r;
    row_nxt       = row_r;
    slot_nxt      = (phase_r == PH_IDLE) ? slot_r : slot_r + 1'b1;
    loads_nxt     = loads_r;
    row_base_nxt  = row_base_r;
    group_nxt     = group_r;
    group_len_nxt = group_len_r;
    reading_nxt   = reading_r;
    second_nxt    = second_r;
    col_nxt       = col_r;
    idx_nxt       = idx_r;
    addr_nxt      = addr_r;
    diag_a_nxt    = diag_a_r;
    diag_b_nxt    = diag_b_r;
    diag_row_nxt  = diag_row_r;
    pair_nxt      = pair_r;
    gen_req       = 1'b0;
    gen_we        = 1'b0;
    gen_addr      = '0;
    gen_wdata     = '0;
    gen_tok       = '0;
    gen_done      = 1'b0;
    row_start     = 1'b0;
    hold_take     = '0;
    hole          = 1'b0;
    hole_entry    = 1'b0;

    unique case (phase_r)
      // Load phase: R_i, diagonal write, Lq_i0 .. Lq_i,i-1 and two hole pairs.
      // Row D is the drain, with the hole pairs alone.
      PH_LOAD: begin
        if (row_live && slot_r == '0) begin
          row_start       = 1'b1;
          gen_req         = 1'b1;
          gen_addr        = row_base_r + WORK_AW'(row_r);
          gen_tok.kind    = TOK_ROOT;
          gen_tok.row_odd = row_r[0];
        end else if (row_live && slot_r == STEP_W'(DIAG_SLOT)) begin
          gen_req   = 1'b1;
          gen_we    = 1'b1;
          gen_addr  = WORK_AW'(T) + row_base_r + WORK_AW'(row_r);
          gen_wdata = diag_value_r;
        end else if (load_hole) begin
          hole       = 1'b1;
          hole_entry = slot_r == STEP_W'(HOLE_FIRST + 1) || slot_r == STEP_W'(HOLE_SECOND + 1);
        end else if (row_live && ROW_W'(loads_r) < row_r) begin
          gen_req         = 1'b1;
          gen_addr        = row_base_r + WORK_AW'(loads_r);
          gen_tok.kind    = TOK_LQ;
          gen_tok.row_odd = row_r[0];
          gen_tok.idx     = loads_r;
          loads_nxt       = loads_r + 1'b1;
        end

        if (!row_live && slot_r == STEP_W'(DONE_SLOT)) begin
          gen_done  = 1'b1;
          phase_nxt = PH_IDLE;
          run_nxt   = 1'b0;
        end else if (row_live && slot_r == load_last) begin
          slot_nxt = '0;
          if (row_r == '0) begin
            row_nxt      = row_next;
            loads_nxt    = '0;
            row_base_nxt = row_base_r + 1'b1;
          end else begin
            phase_nxt     = PH_GROUP;
            group_nxt     = '0;
            group_len_nxt = group_length(row_r, '0);
            reading_nxt   = 1'b1;
            second_nxt    = 1'b0;
            col_nxt       = '0;
            idx_nxt       = '0;
            addr_nxt      = WORK_AW'(T);
            diag_a_nxt    = '0;
            diag_b_nxt    = diag_row_r;
          end
        end
      end

      // Groups: segments j = m and j = i-1-m, or the middle one alone, then
      // padding and a hole pair
      PH_GROUP: begin
        if (reading_r) begin
          gen_req         = 1'b1;
          gen_addr        = addr_r;
          gen_tok.kind    = TOK_PROD;
          gen_tok.first   = idx_r == col_r;
          gen_tok.last    = ROW_W'(idx_r) == row_r - 1'b1;
          gen_tok.entry   = second_r;
          gen_tok.pair    = pair_r;
          gen_tok.row_odd = row_r[0];
          gen_tok.col     = col_r;
          gen_tok.idx     = idx_r;
          if (ROW_W'(idx_r) == row_r - 1'b1) begin
            if (!second_r && pair_group) begin
              second_nxt = 1'b1;
              col_nxt    = IDX_W'(row_r - 1'b1 - ROW_W'(group_r));
              idx_nxt    = IDX_W'(row_r - 1'b1 - ROW_W'(group_r));
              addr_nxt   = WORK_AW'(T) + diag_b_r;
            end else begin
              reading_nxt = 1'b0;
            end
          end else begin
            idx_nxt  = idx_r + 1'b1;
            addr_nxt = addr_r + WORK_AW'(idx_r) + 1'b1;
          end
        end else if (slot_r >= group_len_r - STEP_W'(2)) begin
          hole       = 1'b1;
          hole_entry = slot_r == group_len_r - 1'b1;
        end

        if (slot_r == group_len_r - 1'b1) begin
          slot_nxt = '0;
          if (last_group) begin
            phase_nxt    = PH_LOAD;
            row_nxt      = row_next;
            loads_nxt    = '0;
            row_base_nxt = row_base_r + WORK_AW'(row_next);
            diag_row_nxt = diag_row_r + WORK_AW'(row_next);
          end else begin
            group_nxt     = group_r + 1'b1;
            group_len_nxt = group_length(row_r, group_r + 1'b1);
            reading_nxt   = 1'b1;
            second_nxt    = 1'b0;
            col_nxt       = IDX_W'(group_r) + 1'b1;
            idx_nxt       = IDX_W'(group_r) + 1'b1;
            diag_a_nxt    = diag_a_r + WORK_AW'(group_r) + WORK_AW'(2);
            diag_b_nxt    = diag_b_r - WORK_AW'(row_r - ROW_W'(group_r));
            addr_nxt      = WORK_AW'(T) + diag_a_nxt;
          end
        end
      end

      default: begin
      end
    endcase

    // Hole: write a held Wq, and the multiplier is free three slots later
    if (hole) begin
      gen_tok.kind  = TOK_HOLE;
      gen_tok.entry = hole_entry;
      gen_tok.pair  = pair_r;
      if (hold_valid_r[hole_entry]) begin
        gen_req               = 1'b1;
        gen_we                = 1'b1;
        gen_addr              = hold_addr_r[hole_entry];
        gen_wdata             = hold_value_r[hole_entry];
        hold_take[hole_entry] = 1'b1;
      end
      if (hole_entry) begin
        pair_nxt = ~pair_r;
      end
    end

    if (i_start) begin
      phase_nxt    = PH_LOAD;
      run_nxt      = 1'b1;
      row_nxt      = '0;
      slot_nxt     = '0;
      loads_nxt    = '0;
      row_base_nxt = '0;
      diag_row_nxt = '0;
      pair_nxt     = 1'b0;
    end

    if (kill) begin
      phase_nxt = PH_IDLE;
      run_nxt   = 1'b0;
      gen_req   = 1'b0;
      gen_we    = 1'b0;
      gen_addr  = '0;
      gen_wdata = '0;
      gen_tok   = '0;
      gen_done  = 1'b0;
      hold_take = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r     <= PH_IDLE;
      run_r       <= 1'b0;
      row_r       <= '0;
      slot_r      <= '0;
      loads_r     <= '0;
      row_base_r  <= '0;
      group_r     <= '0;
      group_len_r <= '0;
      reading_r   <= 1'b0;
      second_r    <= 1'b0;
      col_r       <= '0;
      idx_r       <= '0;
      addr_r      <= '0;
      diag_a_r    <= '0;
      diag_b_r    <= '0;
      diag_row_r  <= '0;
      pair_r      <= 1'b0;
    end else begin
      phase_r     <= phase_nxt;
      run_r       <= run_nxt;
      row_r       <= row_nxt;
      slot_r      <= slot_nxt;
      loads_r     <= loads_nxt;
      row_base_r  <= row_base_nxt;
      group_r     <= group_nxt;
      group_len_r <= group_len_nxt;
      reading_r   <= reading_nxt;
      second_r    <= second_nxt;
      col_r       <= col_nxt;
      idx_r       <= idx_nxt;
      addr_r      <= addr_nxt;
      diag_a_r    <= diag_a_nxt;
      diag_b_r    <= diag_b_nxt;
      diag_row_r  <= diag_row_nxt;
      pair_r      <= pair_nxt;
    end
  end

  // Row context
  always_ff @(posedge i_clk) begin
    if (row_start) begin
      ctx_shift_r[row_r[0]] <= {~row_g[G_W-1], row_g[G_W-2:0]};
      ctx_wbase_r[row_r[0]] <= WORK_AW'(T) + row_base_r;
      diag_shift_r          <= DIAG_SH_W'(WQ_DIAG_SH) + DIAG_SH_W'(row_g) - DIAG_SH_W'(i_gmin);
    end
  end

  // ==========================================================================
  // RAM slot, cache index and read data
  // ==========================================================================
  token_t tok_r[ST_DATA+1];

  assign flush = kill || gen_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ram_req    <= 1'b0;
      o_ram_we     <= 1'b0;
      o_ram_addr   <= '0;
      o_ram_wdata  <= '0;
      o_cache_ridx <= '0;
      o_done       <= 1'b0;
      o_fail       <= 1'b0;
      for (int s = 0; s <= ST_DATA; s++) begin
        tok_r[s] <= '0;
      end
    end else begin
      o_ram_req    <= gen_req;
      o_ram_we     <= gen_we;
      o_ram_addr   <= gen_addr;
      o_ram_wdata  <= gen_wdata;
      o_cache_ridx <= '0;
      if (!flush && tok_r[ST_IDX-1].kind == TOK_PROD) begin
        o_cache_ridx <= tok_r[ST_IDX-1].idx;
      end
      o_done   <= gen_done;
      o_fail   <= fail_now && !i_abort;
      tok_r[0] <= gen_tok;
      for (int s = 1; s <= ST_DATA; s++) begin
        tok_r[s] <= flush ? '0 : tok_r[s-1];
      end
    end
  end

  // ==========================================================================
  // Operands: Wq_kj x Lq_ik, or Qm x R_i at a hole
  // ==========================================================================
  logic        [       3:0]             bank_valid_r;
  logic        [       3:0]             bank_over_r;
  logic        [       3:0][FMUL_W-1:0] bank_qm_r;
  logic        [       3:0]             bank_row_odd_r;
  logic        [       3:0][ IDX_W-1:0] bank_col_r;
  logic        [       3:0]             bank_set;
  logic        [       3:0]             bank_take;

  token_t                               tok_data;
  logic        [       1:0]             bank_sel;
  logic signed [FMUL_W-1:0]             operand_a;
  logic signed [FMUL_W-1:0]             operand_b;
  mul_token_t                           mtok_in;
  logic                                 cache_we_nxt;
  logic                                 root_load;

  always_comb begin
    tok_data     = tok_r[ST_DATA];
    bank_sel     = {~tok_data.pair, tok_data.entry};
    operand_a    = '0;
    operand_b    = '0;
    mtok_in      = '0;
    bank_take    = '0;
    cache_we_nxt = 1'b0;
    root_load    = 1'b0;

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
        if (bank_valid_r[bank_sel]) begin
          operand_a           = bank_qm_r[bank_sel];
          operand_b           = FMUL_W'(ctx_root_r[bank_row_odd_r[bank_sel]]);
          mtok_in.scale       = 1'b1;
          mtok_in.entry       = tok_data.entry;
          mtok_in.row_odd     = bank_row_odd_r[bank_sel];
          mtok_in.over        = bank_over_r[bank_sel];
          mtok_in.col         = bank_col_r[bank_sel];
          bank_take[bank_sel] = 1'b1;
        end
      end
      TOK_LQ: begin
        cache_we_nxt = 1'b1;
      end
      TOK_ROOT: begin
        root_load = 1'b1;
      end
      default: begin
      end
    endcase
  end

  mul_token_t mtok_r[ST_MUL:ST_FINE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_mul_a       <= '0;
      o_mul_b       <= '0;
      o_cache_we    <= 1'b0;
      o_cache_widx  <= '0;
      o_cache_wdata <= '0;
      for (int s = ST_MUL; s <= ST_FINE; s++) begin
        mtok_r[s] <= '0;
      end
    end else if (flush) begin
      o_mul_a       <= '0;
      o_mul_b       <= '0;
      o_cache_we    <= 1'b0;
      o_cache_widx  <= '0;
      o_cache_wdata <= '0;
      for (int s = ST_MUL; s <= ST_FINE; s++) begin
        mtok_r[s] <= '0;
      end
    end else begin
      o_mul_a        <= operand_a;
      o_mul_b        <= operand_b;
      o_cache_we     <= cache_we_nxt;
      o_cache_widx   <= cache_we_nxt ? tok_data.idx : '0;
      o_cache_wdata  <= cache_we_nxt ? i_ram_rdata : '0;
      mtok_r[ST_MUL] <= mtok_in;
      for (int s = ST_MUL + 1; s <= ST_FINE; s++) begin
        mtok_r[s] <= mtok_r[s-1];
      end
    end
  end

  // ==========================================================================
  // Diagonal: Wq_ii = R_i >> (9 + g_i - gmin)
  // ==========================================================================
  logic root_s3_r;
  logic root_s3_odd_r;
  logic root_s4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      root_s3_r <= 1'b0;
      root_s4_r <= 1'b0;
    end else begin
      root_s3_r <= root_load && !flush;
      root_s4_r <= root_s3_r && !flush;
    end
  end

  always_ff @(posedge i_clk) begin
    if (root_load) begin
      ctx_root_r[tok_data.row_odd] <= i_ram_rdata;
    end
    root_s3_odd_r <= tok_data.row_odd;
    if (root_s3_r) begin
      diag_value_r <= ctx_root_r[root_s3_odd_r] >> diag_shift_r;
    end
  end

  // ==========================================================================
  // Product and exact sum
  // ==========================================================================
  // Carry-save accumulation, one full adder deep per cycle. Qv is minus the
  // sum, so every product is added as ~p, and its +1 enters at the free
  // carry LSB.
  logic signed [FPROD_W-1:0]            product_r;
  logic        [ FACC_W-1:0]            term;
  logic        [ FACC_W-1:0]            base_sum;
  logic        [ FACC_W-1:0]            base_carry;
  logic        [ FACC_W-2:0]            majority;
  logic        [ FACC_W-1:0]            sum_r;
  logic        [ FACC_W-1:0]            carry_r;
  logic        [   SEGS-1:0][SEG_W-1:0] seg_sum_r;
  logic        [   SEGS-1:0]            seg_gen_r;
  logic        [   SEGS-1:0]            seg_prop_r;
  logic                                 seg_carry;
  logic        [ FACC_W-1:0]            qv_resolved;
  logic        [ FACC_W-1:0]            qv_r;

  assign term = ~FACC_W'(product_r);
  assign base_sum = mtok_r[ST_SUM0].first ? '0 : sum_r;
  assign base_carry = mtok_r[ST_SUM0].first ? '0 : carry_r;
  assign majority   = (FACC_W - 1)'((base_sum & base_carry) | (base_sum & term)
      | (base_carry & term));

  always_ff @(posedge i_clk) begin
    product_r <= i_mul_p;
    if (mtok_r[ST_SUM0].prod) begin
      sum_r   <= base_sum ^ base_carry ^ term;
      carry_r <= {majority, 1'b1};
    end
  end

  // Two-stage carry resolve of a finished sum. Every segment is added on its
  // own first, and the carry passes up the segments in the next cycle.
  always_ff @(posedge i_clk) begin
    if (mtok_r[ST_SUM1].prod && mtok_r[ST_SUM1].last) begin
      for (int k = 0; k < SEGS; k++) begin
        {seg_gen_r[k], seg_sum_r[k]} <= {1'b0, sum_r[k*SEG_W+:SEG_W]}
            + {1'b0, carry_r[k*SEG_W+:SEG_W]};
        seg_prop_r[k] <= &(sum_r[k*SEG_W+:SEG_W] ^ carry_r[k*SEG_W+:SEG_W]);
      end
    end
  end

  always_comb begin
    seg_carry = 1'b0;
    for (int k = 0; k < SEGS; k++) begin
      qv_resolved[k*SEG_W+:SEG_W] = seg_sum_r[k] + SEG_W'(seg_carry);
      seg_carry = seg_gen_r[k] || (seg_prop_r[k] && seg_carry);
    end
  end

  always_ff @(posedge i_clk) begin
    if (mtok_r[ST_SUM2].prod && mtok_r[ST_SUM2].last) begin
      qv_r <= qv_resolved;
    end
  end

  // ==========================================================================
  // Qm = Qv >> (g_i + 11), coarse then fine
  // ==========================================================================
  logic        [ EXP_W-1:0] coarse_shift;
  logic        [       2:0] fine_shift;
  logic signed [QEXT_W-1:0] qv_ext;
  logic signed [QEXT_W-1:0] coarse_r;
  logic signed [QEXT_W-1:0] fine;
  logic                     fine_over;

  always_comb begin
    coarse_shift = {ctx_shift_r[mtok_r[ST_COARSE].row_odd][EXP_W-1:3], 3'b000};
    fine_shift   = ctx_shift_r[mtok_r[ST_FINE].row_odd][2:0];
    qv_ext       = {qv_r, PAD_W'(0)};
    fine         = coarse_r >>> fine_shift;
    fine_over    = !fits_signed(FIT_MAX_W'(fine), QEXT_W, FMUL_W);
  end

  always_ff @(posedge i_clk) begin
    if (mtok_r[ST_COARSE].prod && mtok_r[ST_COARSE].last) begin
      coarse_r <= qv_ext >>> coarse_shift;
    end
  end

  always_comb begin
    bank_set = '0;
    if (mtok_r[ST_FINE].prod && mtok_r[ST_FINE].last) begin
      bank_set[{mtok_r[ST_FINE].pair, mtok_r[ST_FINE].entry}] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_valid_r <= '0;
    end else if (flush || i_start) begin
      bank_valid_r <= '0;
    end else begin
      bank_valid_r <= (bank_valid_r & ~bank_take) | bank_set;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 4; b++) begin
      if (bank_set[b]) begin
        bank_qm_r[b]      <= fine[FMUL_W-1:0];
        bank_over_r[b]    <= fine_over;
        bank_row_odd_r[b] <= mtok_r[ST_FINE].row_odd;
        bank_col_r[b]     <= mtok_r[ST_FINE].col;
      end
    end
  end

  // ==========================================================================
  // Wq = (Qm x R_i) >> 34, range check and hold for the next hole pair
  // ==========================================================================
  logic [WORK_W-1:0] wq;
  logic              range_bad;
  logic              range_bad_r;
  logic [WORK_W-1:0] cand_r;
  logic [WORK_W-1:0] mag_r;
  logic [WORK_W-1:0] off_max_r;
  logic [WORK_W-1:0] diag_max_r;
  logic [       1:0] hold_set;

  always_comb begin
    wq = product_r[PROD_SHIFT+:WORK_W];
    range_bad = mtok_r[ST_HOLD].over ||
        !fits_signed(FIT_MAX_W'(product_r), FPROD_W, PROD_SHIFT + WORK_W);
    hold_set = '0;
    if (mtok_r[ST_HOLD].scale) begin
      hold_set[mtok_r[ST_HOLD].entry] = 1'b1;
    end
    fail_now = mtok_r[ST_MAG].scale && range_bad_r;
    kill     = i_abort || fail_now;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= '0;
    end else if (flush || i_start) begin
      hold_valid_r <= '0;
    end else begin
      hold_valid_r <= (hold_valid_r & ~hold_take) | hold_set;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < 2; h++) begin
      if (hold_set[h]) begin
        hold_value_r[h] <= wq;
        hold_addr_r[h]  <= ctx_wbase_r[mtok_r[ST_HOLD].row_odd] + WORK_AW'(mtok_r[ST_HOLD].col);
      end
    end
    if (mtok_r[ST_HOLD].scale) begin
      range_bad_r <= range_bad;
      cand_r      <= wq;
    end
    if (mtok_r[ST_MAG].scale) begin
      mag_r <= cand_r[WORK_W-1] ? -cand_r : cand_r;
    end
  end

  // ==========================================================================
  // Largest |Wq|
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      off_max_r  <= '0;
      diag_max_r <= '0;
      o_max      <= '0;
    end else if (i_start) begin
      off_max_r  <= '0;
      diag_max_r <= '0;
      o_max      <= '0;
    end else begin
      if (mtok_r[ST_MAX].scale && mag_r > off_max_r) begin
        off_max_r <= mag_r;
      end
      if (root_s4_r && diag_value_r > diag_max_r) begin
        diag_max_r <= diag_value_r;
      end
      o_max <= (off_max_r > diag_max_r) ? off_max_r : diag_max_r;
    end
  end

  // Read data validity follows the fixed schedule
  logic unused_rvalid;

  assign unused_rvalid = i_ram_rvalid;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (DET_BANDS < 8 || DET_BANDS > MAX_DET_BANDS || DET_BANDS % 4 != 0) begin : g_bands_bad
    $error("ino_factor_inv: DET_BANDS outside 8 to 64 or not a multiple of 4");
  end

  if (DIAG_SLOT >= HOLE_FIRST || CACHE_LAT != 1) begin : g_slots_bad
    $error("ino_factor_inv: load phase slots overlap");
  end

  // Qm of a group's last read is in the bank when the next hole pair reads it
  if (ST_FINE - 1 > GROUP_MIN + 1 || ST_HOLD + 1 > GROUP_MIN) begin : g_holes_close
    $error("ino_factor_inv: hole pairs closer than the pipeline");
  end

  if (QEXT_W > FIT_MAX_W || FPROD_W > FIT_MAX_W) begin : g_fit_wide
    $error("ino_factor_inv: Qm or the product wider than fits_signed takes");
  end

  if (FACC_W % SEG_W != 0) begin : g_segments_bad
    $error("ino_factor_inv: the sum does not split into whole segments");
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

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !run_r);

  a_one_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_done && o_fail));

  a_done_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> cycle_r + 1 == INV_CYCLES);

  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !run_r |-> !o_ram_req && !o_ram_we && o_ram_addr == '0 && o_ram_wdata == '0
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

  a_bank_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (bank_set & (bank_valid_r | bank_take)) == '0);

  a_hold_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (hold_set & (hold_valid_r | hold_take)) == '0);

  a_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    gen_done |-> bank_valid_r == '0 && hold_valid_r == '0);

  a_one_product :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(mtok_in.prod && mtok_in.scale));

  a_column_exponent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_start |-> row_g >= i_gmin);
`endif

endmodule
