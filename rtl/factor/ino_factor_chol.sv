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
  localparam int POS_W = COL_W + 1;
  localparam int LAST_COL = DET_BANDS - 1;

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
  localparam int COUNT_W = $clog2(max2(WAIT_CYCLES, DRAIN_CYCLES));
  localparam int CHOL_CYCLES = fact_chol_cycles(DET_BANDS);

  // P is below Am_jj x 2^30 < 2^61, so its leading one sits in the low 61 bits
  localparam int PIVOT_W = WORK_W - 1 + AM_FRAC;
  localparam int GROUP_W = 8;
  localparam int GROUPS = (PIVOT_W + GROUP_W - 1) / GROUP_W;
  localparam int GROUP_IDX_W = $clog2(GROUPS);
  localparam int GROUP_POS_W = $clog2(GROUP_W);
  localparam int LEAD_W = GROUP_IDX_W + GROUP_POS_W;
  localparam int HALF_W = LEAD_W - 1;
  localparam int PN_W = 32;
  localparam int PN_FRAC = 32;
  localparam int SEED_IDX_W = 8;
  localparam int SEED_FRAC = 16;

  // The column shift half = floor(lead / 2) gives h = 2 half - 30 and
  // g = half - 14. Padding N by three bits turns N >> (g + 11) into a plain
  // right shift by half, because g + 11 is never below -3.
  localparam int G_OFFSET = AM_FRAC / 2 - 1;
  localparam int NM_LEFT = G_OFFSET - NM_BIAS;
  localparam int NM_FULL_W = FACC_W + NM_LEFT;

  localparam int SEG_W = 12;
  localparam int SEGS = FACC_W / SEG_W;
  localparam int Y_SHIFT = R_FRAC + 1;

  localparam logic signed [FMUL_W-1:0] AM_SCALE = FMUL_W'(1) <<< AM_FRAC;
  localparam logic signed [FMUL_W-1:0] NEWTON_THREE = FMUL_W'(3) <<< R_FRAC;

  // ==========================================================================
  // Types
  // ==========================================================================
  typedef enum logic [2:0] {
    ST_IDLE  = 3'd0,
    ST_PIVOT = 3'd1,
    ST_WAIT  = 3'd2,
    ST_ROWS  = 3'd3,
    ST_DRAIN = 3'd4,
    ST_DONE  = 3'd5
  } state_e;

  // Walk over the columns, one cycle ahead of the work RAM port
  typedef struct packed {
    state_e             state;
    logic [COL_W-1:0]   col;
    logic [POS_W-1:0]   pos;       // place in the pivot row or row period
    logic [COL_W-1:0]   row;
    logic [COUNT_W-1:0] count;     // wait and drain cycles
    logic [WORK_AW-1:0] col_base;  // tri_index(col, 0)
    logic [WORK_AW-1:0] row_base;  // tri_index(row, 0)
    logic [COL_W-1:0]   lq_row;    // row of the next Lq result
  } walk_t;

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
  // The Lq of a column are checked before any of them is stored. They go to
  // the row cache at their rows' indices, and each is written to the work
  // RAM during the next column, in the slot where that column would have
  // read it, and taken from the cache instead.
  walk_t walk_r;
  walk_t walk_nxt;
  logic  pivot_fail;
  logic  range_fail_r;
  logic  flush;
  logic  read_go;
  logic  held_go;
  logic  ram_read_go;
  logic  write_r_go;
  logic  write_held_go;
  logic  held_valid_r;
  logic  lq_store;

  assign flush = i_abort || pivot_fail || range_fail_r;

  assign read_go = (walk_r.state == ST_PIVOT)
      || ((walk_r.state == ST_ROWS) && (walk_r.pos <= POS_W'(walk_r.col)));
  assign held_go = read_go && (walk_r.col != '0) && (walk_r.pos == POS_W'(walk_r.col) - POS_W'(1));
  assign ram_read_go = read_go && !held_go;
  assign write_r_go = (walk_r.state == ST_DRAIN) && (walk_r.count == COUNT_W'(DRAIN_CYCLES - 1));
  assign write_held_go = held_valid_r && !ram_read_go && !write_r_go;

  always_comb begin
    walk_nxt = walk_r;

    unique case (walk_r.state)
      ST_IDLE: begin
        if (i_start) begin
          walk_nxt       = '0;
          walk_nxt.state = ST_PIVOT;
        end
      end

      ST_PIVOT: begin
        if (walk_r.pos >= POS_W'(walk_r.col)) begin
          walk_nxt.state = ST_WAIT;
          walk_nxt.pos   = '0;
          walk_nxt.count = '0;
        end else begin
          walk_nxt.pos = walk_r.pos + 1'b1;
        end
      end

      ST_WAIT: begin
        if (walk_r.count >= COUNT_W'(WAIT_CYCLES - 1)) begin
          walk_nxt.count = '0;
          if (walk_r.col >= COL_W'(LAST_COL)) begin
            walk_nxt.state = ST_DRAIN;
          end else begin
            walk_nxt.state    = ST_ROWS;
            walk_nxt.row      = walk_r.col + 1'b1;
            walk_nxt.row_base = walk_r.col_base + WORK_AW'(walk_r.col) + 1'b1;
            walk_nxt.lq_row   = walk_r.col + 1'b1;
          end
        end else begin
          walk_nxt.count = walk_r.count + 1'b1;
        end
      end

      ST_ROWS: begin
        if (walk_r.pos > POS_W'(walk_r.col)) begin
          walk_nxt.pos = '0;
          if (walk_r.row >= COL_W'(LAST_COL)) begin
            walk_nxt.state = ST_DRAIN;
            walk_nxt.count = '0;
          end else begin
            walk_nxt.row      = walk_r.row + 1'b1;
            walk_nxt.row_base = walk_r.row_base + WORK_AW'(walk_r.row) + 1'b1;
          end
        end else begin
          walk_nxt.pos = walk_r.pos + 1'b1;
        end
      end

      ST_DRAIN: begin
        if (walk_r.count >= COUNT_W'(DRAIN_CYCLES - 1)) begin
          if (walk_r.col >= COL_W'(LAST_COL)) begin
            walk_nxt.state = ST_DONE;
          end else begin
            walk_nxt.state    = ST_PIVOT;
            walk_nxt.col      = walk_r.col + 1'b1;
            walk_nxt.pos      = '0;
            walk_nxt.col_base = walk_r.col_base + WORK_AW'(walk_r.col) + 1'b1;
          end
        end else begin
          walk_nxt.count = walk_r.count + 1'b1;
        end
      end

      default: begin
        walk_nxt = '0;
      end
    endcase

    if (lq_store) begin
      walk_nxt.lq_row = walk_r.lq_row + 1'b1;
    end

    if (flush) begin
      walk_nxt = '0;
    end
  end

  ino_tmr_reg #(
      .WIDTH      ($bits(walk_t)),
      .RESET_VALUE('0)
  ) u_walk_tmr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (walk_nxt),
      .o_q    (walk_r)
  );

  // ==========================================================================
  // Work RAM requests
  // ==========================================================================
  logic                    ram_req_r;
  logic                    ram_we_r;
  logic      [WORK_AW-1:0] ram_addr_r;
  logic      [ WORK_W-1:0] ram_wdata_r;
  logic      [ WORK_W-1:0] r_r;
  logic      [WORK_AW-1:0] read_addr;
  logic      [WORK_AW-1:0] held_addr_r;
  logic      [ WORK_W-1:0] held_data_r;
  term_tag_t               term_tag_r   [EDAC_RD_LAT+1];
  term_tag_t               term_tag_nxt;

  assign read_addr = ((walk_r.state == ST_PIVOT) ? walk_r.col_base : walk_r.row_base)
      + WORK_AW'(walk_r.pos);

  // A held Lq of the pivot row sits at the column's own index, one of a
  // later row at that row's index.
  always_comb begin
    term_tag_nxt       = '0;
    term_tag_nxt.valid = read_go && !flush;
    term_tag_nxt.pivot = (walk_r.state == ST_PIVOT);
    term_tag_nxt.first = (walk_r.pos == '0);
    term_tag_nxt.last  = (walk_r.pos == POS_W'(walk_r.col));
    term_tag_nxt.held  = held_go;
    term_tag_nxt.index = walk_r.pos[COL_W-1:0];
    term_tag_nxt.addr  = read_addr;
    if (held_go) begin
      term_tag_nxt.index = (walk_r.state == ST_PIVOT) ? walk_r.col : walk_r.row;
    end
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
        ram_addr_r  <= walk_r.col_base + WORK_AW'(walk_r.col);
        ram_wdata_r <= r_r;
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
        cache_widx_r  <= walk_r.lq_row;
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
  logic signed [        FMUL_W-1:0] term_a;
  logic signed [        FMUL_W-1:0] mul_a_r;
  logic signed [        FMUL_W-1:0] mul_b_r;
  logic signed [        FMUL_W-1:0] mul_a_nxt;
  logic signed [        FMUL_W-1:0] mul_b_nxt;
  mul_tag_t                         mul_tag_r   [FMUL_LAT+1];
  mul_tag_t                         mul_tag_nxt;
  mul_tag_t                         product_tag;

  logic        [        SEED_W-1:0] seed_r;
  logic                             seed_go_r;
  logic        [          PN_W-1:0] pn_r;
  logic signed [        FMUL_W-1:0] y_r;
  logic signed [        FMUL_W-1:0] y_seed;
  logic signed [        FMUL_W-1:0] y_next;
  logic signed [        FMUL_W-1:0] q_next;
  logic signed [        FMUL_W-1:0] e_next;
  logic signed [        FMUL_W-1:0] nm_r;
  logic        [NM_FULL_W-FMUL_W:0] nm_head_r;
  logic                             nm_valid_r;
  logic                             nm_take;
  logic                             newton_go;

  assign product_tag = mul_tag_r[FMUL_LAT];
  assign y_seed = FMUL_W'(seed_r) <<< (R_FRAC - SEED_FRAC);
  assign q_next = FMUL_W'(i_mul_p >>> R_FRAC);
  assign e_next = NEWTON_THREE - FMUL_W'(i_mul_p >>> PN_FRAC);
  assign y_next = FMUL_W'(i_mul_p >>> Y_SHIFT);

  assign newton_go = seed_go_r
      || ((product_tag.op == OP_NEWTON) && (product_tag.step != 3'(NEWTON_PRODUCTS - 1)));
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
    end else if (seed_go_r) begin
      mul_a_nxt        = y_seed;
      mul_b_nxt        = y_seed;
      mul_tag_nxt.op   = OP_NEWTON;
      mul_tag_nxt.step = 3'd0;
    end else if (newton_go) begin
      mul_tag_nxt.op   = OP_NEWTON;
      mul_tag_nxt.step = product_tag.step + 1'b1;
      unique case (product_tag.step)
        3'd0, 3'd3: begin
          mul_a_nxt = FMUL_W'(pn_r);
          mul_b_nxt = q_next;
        end
        3'd1, 3'd4: begin
          mul_a_nxt = y_r;
          mul_b_nxt = e_next;
        end
        default: begin
          mul_a_nxt = y_next;
          mul_b_nxt = y_next;
        end
      endcase
    end else if (nm_take) begin
      mul_a_nxt        = nm_r;
      mul_b_nxt        = FMUL_W'(r_r);
      mul_tag_nxt.op   = OP_SCALE;
      mul_tag_nxt.over = !fits_signed(FIT_MAX_W'(nm_head_r), NM_FULL_W - FMUL_W + 1, 1);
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
  // Carry-save accumulation, one full adder deep per cycle. A subtracted
  // product is inverted and its +1 enters at the free carry LSB.
  logic        [FACC_W-1:0]            term;
  logic        [FACC_W-1:0]            base_sum;
  logic        [FACC_W-1:0]            base_carry;
  logic        [FACC_W-2:0]            majority;
  logic                                term_neg;
  logic        [FACC_W-1:0]            sum_r;
  logic        [FACC_W-1:0]            carry_r;
  logic                                resolve_go_r;
  logic                                resolve_pivot_r;
  logic        [  SEGS-1:0][SEG_W-1:0] seg_sum_r;
  logic        [  SEGS-1:0]            seg_gen_r;
  logic        [  SEGS-1:0]            seg_prop_r;
  logic                                seg_carry;
  logic        [FACC_W-1:0]            n_resolved;
  logic                                low_go_r;
  logic                                low_pivot_r;
  logic signed [FACC_W-1:0]            n_r;
  logic                                n_go_r;
  logic                                n_pivot_r;

  assign term_neg = !product_tag.last;
  assign term = FACC_W'(i_mul_p) ^ {FACC_W{term_neg}};
  assign base_sum = product_tag.first ? '0 : sum_r;
  assign base_carry = product_tag.first ? '0 : carry_r;
  assign majority   = (FACC_W - 1)'((base_sum & base_carry) | (base_sum & term)
      | (base_carry & term));

  always_ff @(posedge i_clk) begin
    if (product_tag.op == OP_TERM) begin
      sum_r   <= base_sum ^ base_carry ^ term;
      carry_r <= {majority, term_neg};
    end
  end

  // Two-stage carry resolve. The first stage adds every segment on its own
  // and keeps its generate and propagate bits. The second passes the carry
  // up the segments and adds it in, so no adder is wider than a segment.
  always_ff @(posedge i_clk) begin
    if (resolve_go_r) begin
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
      n_resolved[k*SEG_W+:SEG_W] = seg_sum_r[k] + SEG_W'(seg_carry);
      seg_carry = seg_gen_r[k] || (seg_prop_r[k] && seg_carry);
    end
  end

  always_ff @(posedge i_clk) begin
    if (low_go_r) begin
      n_r <= n_resolved;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      resolve_go_r    <= 1'b0;
      resolve_pivot_r <= 1'b0;
      low_go_r        <= 1'b0;
      low_pivot_r     <= 1'b0;
      n_go_r          <= 1'b0;
      n_pivot_r       <= 1'b0;
    end else begin
      resolve_go_r    <= (product_tag.op == OP_TERM) && product_tag.last;
      resolve_pivot_r <= product_tag.pivot;
      low_go_r        <= resolve_go_r;
      low_pivot_r     <= resolve_pivot_r;
      n_go_r          <= low_go_r;
      n_pivot_r       <= low_pivot_r;
    end
  end

  // ==========================================================================
  // Pivot normalization
  // ==========================================================================
  localparam int PIVOT_PAD_W = GROUPS * GROUP_W;

  logic        [PIVOT_PAD_W-1:0] pivot_pad;
  logic        [     GROUPS-1:0] group_any;
  logic        [GROUP_POS_W-1:0] group_pos     [GROUPS];
  logic        [     GROUPS-1:0] group_any_r;
  logic        [GROUP_POS_W-1:0] group_pos_r   [GROUPS];
  logic        [    PIVOT_W-1:0] pivot_a_r;
  logic                          norm_a_go_r;
  logic                          norm_a_fail_r;
  logic        [GROUP_IDX_W-1:0] lead_group;
  logic        [     HALF_W-1:0] half;
  logic        [    PIVOT_W-1:0] pivot_b_r;
  logic        [     HALF_W-1:0] half_r;
  logic                          norm_b_go_r;
  logic        [       PN_W-1:0] pivot_scaled;
  logic                          norm_c_go_r;
  logic        [     SEED_W-1:0] seed;
  logic signed [        G_W-1:0] g_r;

  assign pivot_pad  = PIVOT_PAD_W'(n_r[PIVOT_W-1:0]);
  assign pivot_fail = norm_a_go_r && norm_a_fail_r;

  // Leading one within each byte
  always_comb begin
    for (int grp = 0; grp < GROUPS; grp++) begin
      group_any[grp] = |pivot_pad[grp*GROUP_W+:GROUP_W];
      group_pos[grp] = '0;
      for (int bit_idx = 0; bit_idx < GROUP_W; bit_idx++) begin
        if (pivot_pad[grp*GROUP_W+bit_idx]) begin
          group_pos[grp] = GROUP_POS_W'(bit_idx);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (n_go_r && n_pivot_r) begin
      group_any_r   <= group_any;
      group_pos_r   <= group_pos;
      pivot_a_r     <= n_r[PIVOT_W-1:0];
      norm_a_fail_r <= n_r[FACC_W-1] || !(|group_any);
    end
  end

  // Leading byte, then the column shift
  always_comb begin
    lead_group = '0;
    for (int grp = 0; grp < GROUPS; grp++) begin
      if (group_any_r[grp]) begin
        lead_group = GROUP_IDX_W'(grp);
      end
    end
    half = {lead_group, group_pos_r[lead_group][GROUP_POS_W-1:1]};
  end

  always_ff @(posedge i_clk) begin
    if (norm_a_go_r) begin
      pivot_b_r <= pivot_a_r;
      half_r    <= half;
      g_r       <= G_W'(half) - G_W'(G_OFFSET);
    end
  end

  // Pn = P >> h, with h = 2 half - 30 taken as one right shift
  assign pivot_scaled = PN_W'({pivot_b_r, AM_FRAC'(0)} >> {half_r, 1'b0});

  always_ff @(posedge i_clk) begin
    if (norm_b_go_r) begin
      pn_r <= pivot_scaled;
    end
  end

  ino_factor_seed u_seed (
      .i_index(pn_r[PN_W-1-:SEED_IDX_W]),
      .o_seed (seed)
  );

  always_ff @(posedge i_clk) begin
    if (norm_c_go_r) begin
      seed_r <= seed;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      norm_a_go_r <= 1'b0;
      norm_b_go_r <= 1'b0;
      norm_c_go_r <= 1'b0;
      seed_go_r   <= 1'b0;
    end else begin
      norm_a_go_r <= n_go_r && n_pivot_r;
      norm_b_go_r <= norm_a_go_r;
      norm_c_go_r <= norm_b_go_r;
      seed_go_r   <= norm_c_go_r;
    end
  end

  // ==========================================================================
  // Newton steps and row scaling
  // ==========================================================================
  logic signed [NM_FULL_W-1:0] nm_full;

  always_ff @(posedge i_clk) begin
    if (seed_go_r) begin
      y_r <= y_seed;
    end else if ((product_tag.op == OP_NEWTON) && (product_tag.step == 3'd2)) begin
      y_r <= y_next;
    end
    if ((product_tag.op == OP_NEWTON) && (product_tag.step == 3'(NEWTON_PRODUCTS - 1))) begin
      r_r <= WORK_W'(i_mul_p >>> Y_SHIFT);
    end
  end

  // Nm = N >> (g + 11) on the padded N
  assign nm_full = $signed({n_r, NM_LEFT'(0)}) >>> half_r;

  // Nm keeps the bits above the operand, to tell whether it fits.
  always_ff @(posedge i_clk) begin
    if (n_go_r && !n_pivot_r) begin
      nm_r      <= FMUL_W'(nm_full);
      nm_head_r <= nm_full[NM_FULL_W-1:FMUL_W-1];
    end
  end

  // Nm waits for a free multiplier cycle and frees its holder within one
  // row period, before the next row's N arrives.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      nm_valid_r <= 1'b0;
    end else if (n_go_r && !n_pivot_r) begin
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
      g_idx_r  <= write_r_go ? walk_r.col : '0;
      g_data_r <= write_r_go ? g_r : '0;
      done_r   <= (walk_r.state == ST_DONE);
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
  if (NM_FULL_W > FIT_MAX_W || FPROD_W > FIT_MAX_W) begin : g_fit_wide
    $error("ino_factor_chol: Nm or the product wider than fits_signed takes");
  end

`ifndef SYNTHESIS
  logic               run_r;
  logic [       31:0] run_cycle_r;
  logic [FPROD_W-1:0] r_full;
  logic               scale_pending;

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

  assign r_full = FPROD_W'(i_mul_p >>> Y_SHIFT);

  always_comb begin
    scale_pending = nm_valid_r || resolve_go_r || low_go_r || n_go_r;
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
    norm_a_go_r || norm_b_go_r || norm_c_go_r || seed_go_r |-> run_r);

  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !run_r |-> !o_ram_req && !o_ram_we && (o_ram_addr == '0) && (o_ram_wdata == '0)
        && !o_cache_we && (o_cache_widx == '0) && (o_cache_wdata == '0) && (o_cache_ridx == '0)
        && (o_mul_a == '0) && (o_mul_b == '0) && !o_g_we && (o_g_idx == '0) && (o_g_data == '0));

  a_read_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    data_tag.valid && !data_tag.held |-> i_ram_rvalid);

  a_r_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (product_tag.op == OP_NEWTON) && (product_tag.step == 3'(NEWTON_PRODUCTS - 1))
        |-> (r_full >= FPROD_W'(1 << R_FRAC)) && (r_full < FPROD_W'(1) << (R_FRAC + 1)));

  a_multiplier_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(data_tag.valid && newton_go));

  a_nm_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    n_go_r && !n_pivot_r |-> !nm_valid_r || nm_take);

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
    lq_store |-> walk_r.lq_row > walk_r.col && int'(walk_r.lq_row) < DET_BANDS);
`endif

endmodule
