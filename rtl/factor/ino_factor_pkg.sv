// ============================================================================
// ino_factor_pkg.sv : factorization engine formats and step lengths
// ============================================================================

package ino_factor_pkg;

  import ino_pkg::*;

  // ==========================================================================
  // Formats
  // ==========================================================================
  localparam int FMUL_W      = 36;  // shared multiplier operand, signed
  localparam int FPROD_W     = 72;  // product, signed
  localparam int FACC_W      = 72;  // exact accumulator, signed
  localparam int WORK_W      = 32;  // work RAM word
  localparam int WIN_W       = STAT_W + 4;  // window value
  localparam int FEXP_W      = 8;   // shared exponent e, signed
  localparam int G_W         = 6;   // column exponent g, signed
  localparam int SEED_LO     = 64;  // first seed index
  localparam int SEED_HI     = 255; // last seed index
  localparam int SEED_W      = 18;  // seed value
  localparam int AM_FRAC     = 30;  // fraction bits of P and N
  localparam int R_FRAC      = 30;  // fraction bits of R
  localparam int PROD_SHIFT  = 34;  // Lq = (Nm x R) >> 34, Wq = (Qm x R) >> 34
  localparam int NM_BIAS     = 11;  // Nm = N >> (g + 11)
  localparam int WQ_DIAG_SH  = 9;   // Wq_jj = R_j >> 9
  localparam int F_BIAS      = 21;  // F = gmin + 21

  // ==========================================================================
  // Loaded form
  // ==========================================================================
  // Multiplier parts of one entry, in issue order
  localparam int FORM_PARTS  = 3;
  localparam int FORM_PART_W = 2;
  localparam logic [FORM_PART_W-1:0] FORM_PART_LOW  = 2'd0;  // n x S[34:0]
  localparam logic [FORM_PART_W-1:0] FORM_PART_HIGH = 2'd1;  // n x S[51:35]
  localparam logic [FORM_PART_W-1:0] FORM_PART_SUMS = 2'd2;  // s_i x s_j

  // ==========================================================================
  // Run outcomes
  // ==========================================================================
  typedef enum logic [3:0] {
    OUTCOME_NONE    = 4'd0,
    OUTCOME_GOOD    = 4'd1,  // inactive bank written
    OUTCOME_LOW     = 4'd2,  // low window count
    OUTCOME_PIVOT   = 4'd3,
    OUTCOME_RANGE   = 4'd4,  // Lq or Wq out of range
    OUTCOME_ABORT   = 4'd5,  // uncorrectable ring or work RAM word
    OUTCOME_DISCARD = 4'd6,  // bank not free at the end of step 4
    OUTCOME_STOP    = 4'd7,  // HOST_MODE or an upload in step 5
    OUTCOME_ABANDON = 4'd8   // statistics restart
  } fact_outcome_e;

  // Discard causes, one bit each
  localparam int CAUSE_W       = 3;
  localparam int CAUSE_HOST    = 0;
  localparam int CAUSE_UPLOAD  = 1;
  localparam int CAUSE_PENDING = 2;

  // ==========================================================================
  // Latencies (cycles)
  // ==========================================================================
  // Product of the operands presented in cycle c appears in cycle c + FMUL_LAT
  localparam int FMUL_LAT    = 5;
  // Row cache read data follows its index by one cycle
  localparam int CACHE_LAT   = 1;
  // Window data follows o_win_rd by this many cycles
  localparam int WIN_RD_LAT  = EDAC_RD_LAT + 1 + $clog2(MAX_RING_ENTRIES);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  function automatic int work_words(input int det_bands);
    return 2 * tri_entries(det_bands) + det_bands;
  endfunction

  // Packed row-major triangle index of entry (i, j), i >= j
  function automatic int tri_index(input int i, input int j);
    return i * (i + 1) / 2 + j;
  endfunction

  // ==========================================================================
  // Signed range
  // ==========================================================================
  // Widest value that fits_signed can take, above every product and shifted
  // sum of the engine
  localparam int FIT_MAX_W   = 128;

  // A value of value_w bits, signed, fits a signed field of field_w bits when
  // every bit from the field's sign bit up equals the value's sign. The
  // widths are constants at every call, so the loop reduces to one AND and
  // one NOR over the bits above the field.
  function automatic logic fits_signed(input logic [FIT_MAX_W-1:0] value, input int value_w,
                                       input int field_w);
    logic ones;
    logic zeros;
    ones  = 1'b1;
    zeros = 1'b1;
    for (int b = 0; b < FIT_MAX_W; b++) begin
      if (b >= field_w - 1 && b < value_w) begin
        ones  &= value[b];
        zeros &= ~value[b];
      end
    end
    return ones | zeros;
  endfunction

  // ==========================================================================
  // Inversion tokens
  // ==========================================================================
  localparam int INV_IDX_W     = $clog2(MAX_DET_BANDS);  // band index
  // Hole pairs are at least this many slots apart
  localparam int INV_GROUP_MIN = FMUL_LAT + 6;

  typedef enum logic [2:0] {
    TOK_NONE = 3'd0,
    TOK_PROD = 3'd1,
    TOK_LQ   = 3'd2,
    TOK_ROOT = 3'd3,
    TOK_HOLE = 3'd4
  } inv_tok_kind_e;

  // Work RAM slot, carried to its read data
  typedef struct packed {
    inv_tok_kind_e        kind;
    logic                 first;
    logic                 last;
    logic                 entry;
    logic                 pair;
    logic                 row_odd;
    logic [INV_IDX_W-1:0] col;
    logic [INV_IDX_W-1:0] idx;
  } inv_token_t;

  // Multiplier slot, carried to the sum and the Wq stages
  typedef struct packed {
    logic                 prod;
    logic                 scale;
    logic                 first;
    logic                 last;
    logic                 entry;
    logic                 pair;
    logic                 row_odd;
    logic                 over;
    logic [INV_IDX_W-1:0] col;
  } inv_mul_token_t;

  // Qm of a finished sum, held for a hole pair
  typedef struct packed {
    logic                 over;
    logic                 row_odd;
    logic [INV_IDX_W-1:0] col;
    logic [FMUL_W-1:0]    qm;
  } inv_qm_t;

  // ==========================================================================
  // Step lengths, from i_start to o_done
  // ==========================================================================
  function automatic int fact_pass_cycles(input int det_bands);
    int form_start;
    int max_ready;
    int form_last;
    int mean_last;
    // Band-sum reads, three cycles a diagonal, one spare cycle
    form_start = 1 + det_bands / 4 + 3 * det_bands + 1;
    // Largest diagonal known after the ring, the multiplier and the adds
    max_ready  = form_start + WIN_RD_LAT + FMUL_LAT + 8;
    // Last Am write: three cycles an entry, the same path, scale and load
    form_last  = form_start + 3 * tri_entries(det_bands) + WIN_RD_LAT + FMUL_LAT + 10;
    // Last mean write: seventeen cycles a band, the first written after max_ready
    mean_last  = max_ready - 18 + 17 * det_bands + 3;
    return max2(form_last, mean_last) + 1;
  endfunction

  function automatic int fact_chol_cycles(input int det_bands);
    int term_lat;
    int wait_cycles;
    int drain_cycles;
    int total;
    // Read to exact sum, pivot to last Newton product, last row to its write
    term_lat     = EDAC_RD_LAT + FMUL_LAT + 4;
    wait_cycles  = term_lat + 4 + 5 * (FMUL_LAT + 1) - EDAC_RD_LAT;
    drain_cycles = term_lat + FMUL_LAT + 4;
    // Start, then per column: pivot row, wait, row periods, drain
    total        = 2;
    for (int j = 0; j < det_bands; j++) begin
      total += (j + 1) + wait_cycles + (det_bands - 1 - j) * (j + 2) + drain_cycles;
    end
    return total;
  endfunction

  function automatic int fact_inv_cycles(input int det_bands);
    int group_min;
    int hole_first;
    int load_min;
    int done_slot;
    int total;
    // Hole pairs sit at least group_min slots apart, so a product Qm x R
    // started at one pair is written at the next
    group_min  = FMUL_LAT + 6;
    hole_first = group_min - 2;
    load_min   = hole_first + group_min + 2;
    done_slot  = hole_first + FMUL_LAT + 9;
    // Row r: load phase, floor(r/2) pair groups and, for odd r, one more
    total = 2 + done_slot;
    for (int r = 0; r < det_bands; r++) begin
      total += max2(load_min, r + 6);
      total += (r / 2) * max2(r + 3, group_min);
      if (r % 2 == 1) begin
        total += max2((r + 1) / 2 + 2, group_min);
      end
    end
    return total;
  endfunction

  function automatic int fact_out_cycles(input int det_bands);
    // Reads of W and mu from cycle 2, then the product and shift pipeline
    return tri_entries(det_bands) + max2(det_bands + 5, FMUL_LAT + 8);
  endfunction

endpackage
