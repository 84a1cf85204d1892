// ============================================================================
// ino_factor_inv_slots.sv : inversion slot schedule, work RAM slots and diagonal
// ============================================================================

module ino_factor_inv_slots
  import ino_pkg::*;
  import ino_factor_pkg::*;
#(
    parameter  int DET_BANDS = 64,
    localparam int T         = tri_entries(DET_BANDS),
    localparam int WORK_AW   = $clog2(work_words(DET_BANDS)),
    localparam int EXP_W     = G_W
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_start,
    input  logic                                         i_abort,
    input  logic                                         i_fail,
    output logic                                         o_run,
    output logic                                         o_end,
    output logic                                         o_flush,
    output logic                                         o_done,
    output logic                                         o_fail,
    // work RAM
    output logic                                         o_ram_req,
    output logic                                         o_ram_we,
    output logic        [      WORK_AW-1:0]              o_ram_addr,
    output logic        [       WORK_W-1:0]              o_ram_wdata,
    input  logic        [       WORK_W-1:0]              i_ram_rdata,
    // row cache read and the token of the read data
    output logic        [              5:0]              o_cache_ridx,
    output inv_token_t                                   o_tok,
    // held Wq
    input  logic        [              1:0]              i_hold_valid,
    input  logic        [              1:0][ WORK_W-1:0] i_hold_value,
    input  logic        [              1:0][WORK_AW-1:0] i_hold_addr,
    output logic        [              1:0]              o_hold_take,
    // row context
    input  logic        [MAX_DET_BANDS-1:0][    G_W-1:0] i_g,
    input  logic signed [          G_W-1:0]              i_gmin,
    output logic                                         o_row_start,
    output logic                                         o_row_odd,
    output logic        [        EXP_W-1:0]              o_row_shift,
    output logic        [      WORK_AW-1:0]              o_row_wbase,
    output logic        [              1:0][ WORK_W-1:0] o_ctx_root,
    // diagonal
    output logic                                         o_diag_valid,
    output logic        [         WORK_W:0]              o_diag_scaled
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int ROW_W = $clog2(MAX_DET_BANDS + 1);
  localparam int IDX_W = INV_IDX_W;
  localparam int GROUP_W = IDX_W - 1;
  localparam int STEP_W = 7;
  localparam int DIAG_SH_W = G_W + 2;

  // Schedule. A hole pair is two slots without a product read. Each one
  // starts Qm x R for the group before it and writes the Wq of the group
  // before that, so hole pairs are at least INV_GROUP_MIN slots apart.
  localparam int HOLE_FIRST = INV_GROUP_MIN - 2;
  localparam int HOLE_SECOND = HOLE_FIRST + INV_GROUP_MIN;
  localparam int LOAD_MIN = HOLE_SECOND + 2;
  localparam int LOAD_EXTRA = 6;
  localparam int DIAG_SLOT = EDAC_RD_LAT + 3;
  localparam int DONE_SLOT = HOLE_FIRST + FMUL_LAT + 9;

  // Token stages, counted from the RAM slot
  localparam int ST_IDX = EDAC_RD_LAT - CACHE_LAT;
  localparam int ST_DATA = EDAC_RD_LAT;

  // ==========================================================================
  // Types
  // ==========================================================================
  typedef enum logic [1:0] {
    PH_IDLE  = 2'd0,
    PH_LOAD  = 2'd1,
    PH_GROUP = 2'd2
  } phase_e;

  // ==========================================================================
  // Slot generator state
  // ==========================================================================
  phase_e                   phase_r;
  phase_e                   phase_nxt;
  logic                     run_r;
  logic                     run_nxt;
  logic       [  ROW_W-1:0] row_r;
  logic       [  ROW_W-1:0] row_nxt;
  logic       [ STEP_W-1:0] slot_r;
  logic       [ STEP_W-1:0] slot_nxt;
  logic       [  IDX_W-1:0] loads_r;
  logic       [  IDX_W-1:0] loads_nxt;
  logic       [WORK_AW-1:0] row_base_r;
  logic       [WORK_AW-1:0] row_base_nxt;
  logic       [GROUP_W-1:0] group_r;
  logic       [GROUP_W-1:0] group_nxt;
  logic       [ STEP_W-1:0] group_len_r;
  logic       [ STEP_W-1:0] group_len_nxt;
  logic                     reading_r;
  logic                     reading_nxt;
  logic                     second_r;
  logic                     second_nxt;
  logic       [  IDX_W-1:0] col_r;
  logic       [  IDX_W-1:0] col_nxt;
  logic       [  IDX_W-1:0] idx_r;
  logic       [  IDX_W-1:0] idx_nxt;
  logic       [WORK_AW-1:0] addr_r;
  logic       [WORK_AW-1:0] addr_nxt;
  logic       [WORK_AW-1:0] diag_a_r;
  logic       [WORK_AW-1:0] diag_a_nxt;
  logic       [WORK_AW-1:0] diag_b_r;
  logic       [WORK_AW-1:0] diag_b_nxt;
  logic       [WORK_AW-1:0] diag_row_r;
  logic       [WORK_AW-1:0] diag_row_nxt;
  logic                     pair_r;
  logic                     pair_nxt;

  // Generator outputs
  logic                     gen_req;
  logic                     gen_we;
  logic       [WORK_AW-1:0] gen_addr;
  logic       [ WORK_W-1:0] gen_wdata;
  inv_token_t               gen_tok;
  logic                     gen_done;
  logic                     row_start;
  logic       [        1:0] hold_take;

  // Shared with the pipeline
  logic                     kill;
  logic                     flush;
  logic       [ WORK_W-1:0] diag_value_r;

  assign kill = i_abort || i_fail;

  // Row root, one per row parity, so the tail of a row can still use its
  // own R while the next row loads
  logic        [          1:0][WORK_W-1:0] ctx_root_r;
  logic        [DIAG_SH_W-1:0]             diag_shift_r;

  // ==========================================================================
  // Slot generator
  // ==========================================================================
  logic                                    row_live;
  logic        [   STEP_W-1:0]             load_last;
  logic                                    pair_group;
  logic                                    last_group;
  logic        [    ROW_W-1:0]             group_twice;
  logic                                    hole;
  logic                                    hole_entry;
  logic                                    load_hole;
  logic        [    ROW_W-1:0]             row_next;
  logic signed [      G_W-1:0]             row_g;

  function automatic logic [STEP_W-1:0] group_length(input logic [ROW_W-1:0] row,
                                                     input logic [GROUP_W-1:0] group);
    int reads;
    if (2 * int'(group) + 2 <= int'(row)) begin
      reads = int'(row) + 1;
    end else begin
      reads = int'(row) - int'(group);
    end
    return STEP_W'(max2(reads + 2, INV_GROUP_MIN));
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
      if (i_hold_valid[hole_entry]) begin
        gen_req               = 1'b1;
        gen_we                = 1'b1;
        gen_addr              = i_hold_addr[hole_entry];
        gen_wdata             = i_hold_value[hole_entry];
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

  assign o_run       = run_r;
  assign o_end       = gen_done;
  assign o_hold_take = hold_take;

  // Row context. The root is loaded from its read below, and the shift and
  // Wq base go to the product stages, which keep them per row parity.
  always_ff @(posedge i_clk) begin
    if (row_start) begin
      diag_shift_r <= DIAG_SH_W'(WQ_DIAG_SH) + DIAG_SH_W'(row_g) - DIAG_SH_W'(i_gmin);
    end
  end

  assign o_row_start = row_start;
  assign o_row_odd   = row_r[0];
  assign o_row_shift = {~row_g[G_W-1], row_g[G_W-2:0]};
  assign o_row_wbase = WORK_AW'(T) + row_base_r;

  // ==========================================================================
  // RAM slot, cache index and read data
  // ==========================================================================
  inv_token_t tok_r[ST_DATA+1];

  assign flush   = kill || gen_done;
  assign o_flush = flush;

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
      o_fail   <= i_fail && !i_abort;
      tok_r[0] <= gen_tok;
      for (int s = 1; s <= ST_DATA; s++) begin
        tok_r[s] <= flush ? '0 : tok_r[s-1];
      end
    end
  end

  assign o_tok = tok_r[ST_DATA];

  // ==========================================================================
  // Diagonal: Wq_ii = R_i >> 9, and Wq_ii / 2^(g_i - gmin) for the maximum
  // ==========================================================================
  logic              root_load;
  logic              root_odd;
  logic              root_s3_r;
  logic              root_s3_odd_r;
  logic              root_s4_r;
  logic [WORK_W-1:0] root;
  logic [WORK_W-1:0] diag_drop_mask;
  logic [WORK_W-1:0] diag_floor_r;
  logic              diag_round_r;

  assign root_load = tok_r[ST_DATA].kind == TOK_ROOT;
  assign root_odd  = tok_r[ST_DATA].row_odd;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      root_s3_r <= 1'b0;
      root_s4_r <= 1'b0;
    end else begin
      root_s3_r <= root_load && !flush;
      root_s4_r <= root_s3_r && !flush;
    end
  end

  // The maximum takes the scaled diagonal as a floor and a round-up bit,
  // the bits of R_i >> 9 that the column shift drops
  assign root           = ctx_root_r[root_s3_odd_r];
  assign diag_drop_mask = ~({WORK_W{1'b1}} << diag_shift_r) & ({WORK_W{1'b1}} << WQ_DIAG_SH);

  always_ff @(posedge i_clk) begin
    if (root_load) begin
      ctx_root_r[root_odd] <= i_ram_rdata;
    end
    root_s3_odd_r <= root_odd;
    if (root_s3_r) begin
      diag_value_r <= root >> WQ_DIAG_SH;
      diag_floor_r <= root >> diag_shift_r;
      diag_round_r <= |(root & diag_drop_mask);
    end
  end

  assign o_ctx_root    = ctx_root_r;
  assign o_diag_valid  = root_s4_r;
  assign o_diag_scaled = {diag_floor_r, diag_round_r};

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (DIAG_SLOT >= HOLE_FIRST || CACHE_LAT != 1) begin : g_slots_bad
    $error("ino_factor_inv_slots: load phase slots overlap");
  end

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !run_r);

  a_column_exponent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_start |-> row_g >= i_gmin);
`endif

endmodule
