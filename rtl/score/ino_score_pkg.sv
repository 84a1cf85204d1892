// ============================================================================
// ino_score_pkg.sv : score engine chain and pipeline types
// ============================================================================

package ino_score_pkg;

  import ino_pkg::*;

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int WORD_ENTRIES = 4;             // W mantissas per word
  localparam int COL_W        = 6;             // column of a triangle entry
  localparam int ROW_W        = 7;             // row, one past DET_BANDS
  localparam int PROD_W       = 2 * MUL_W;     // multiplier product
  localparam int SQ_W         = 2 * YM_W - 1;  // ym squared, unsigned
  // |acc| <= 64 * 2^23 * 2^24 = 2^53, so t = bitlen(|acc|) - 24 stays below 31
  localparam int T_W = 5;
  localparam int S_W = 4;   // pixel shift, 0 to 8
  localparam int E_W = 11;  // square scale exponent

  // ==========================================================================
  // Chain control, one register per lane
  // ==========================================================================
  // Lane-local cycle u counts from W word 0 at the lane. Each field below is
  // placed on the chain at the cycle its consumer needs it.
  typedef struct packed {
    logic                               start;       // u = -2
    logic                               hand_over;   // u = 4
    logic                               norm;        // ym operand load
    logic                               norm_first;
    logic                               sel_valid;   // columns of word u
    logic [WORD_ENTRIES-1:0][COL_W-1:0] sel_col;
    logic                               acc_valid;   // row ends of word u-MUL_LAT
    logic                               acc_first;
    logic [WORD_ENTRIES-1:0]            acc_end;
    logic [WORD_ENTRIES-1:0]            acc_live;
  } score_ctl_t;

  // The exponent rides with every word, and a lane takes it with word 0
  typedef struct packed {
    logic                              valid;
    logic                              first;
    logic                              ok;
    logic signed [WE_W-1:0]            exp;
    logic [WORD_ENTRIES-1:0][WM_W-1:0] mant;
  } score_w_t;

  // ==========================================================================
  // Feed, shared part and one pixel's sample
  // ==========================================================================
  typedef struct packed {
    logic            valid;
    logic [5:0]      band;
    logic            first;
    logic            last;
    logic [MU_W-1:0] mu;
    logic            mu_ok;
  } score_feed_common_t;

  typedef struct packed {
    logic [X_W-1:0] x;
    pix_status_t    stat;
    logic           pix;
  } score_sample_t;

  // ==========================================================================
  // y buffer entry
  // ==========================================================================
  typedef struct packed {
    logic signed [YM_W-1:0] ym;
    logic [T_W-1:0]         t;
  } score_y_t;

  // ==========================================================================
  // Carry-save sums
  // ==========================================================================
  // Wide sums stay as a save and a carry row, and pipeline stages resolve
  // them one chunk of CHUNK_W bits at a time. No stage then holds a carry
  // chain longer than a chunk, whatever adder form synthesis picks for it.
  // Rows wrap modulo 2^ACC_W, which is exact while the true sum is in range.
  localparam int CHUNK_W  = (ACC_W + 2) / 3;
  localparam int MID_W    = 2 * CHUNK_W;
  localparam int REST1_W  = ACC_W - CHUNK_W;
  localparam int REST2_W  = ACC_W - MID_W;

  typedef struct packed {
    logic [ACC_W-1:0] save;
    logic [ACC_W-1:0] carry;
  } cs_pair_t;

  // Low chunk resolved
  typedef struct packed {
    logic [REST1_W-1:0] save;
    logic [REST1_W-1:0] carry;
    logic               cin;
    logic [CHUNK_W-1:0] low;
  } cs_low_t;

  // Two chunks resolved
  typedef struct packed {
    logic [REST2_W-1:0] save;
    logic [REST2_W-1:0] carry;
    logic               cin;
    logic [  MID_W-1:0] low;
  } cs_mid_t;

  function automatic cs_pair_t add3(input logic [ACC_W-1:0] a, input logic [ACC_W-1:0] b,
                                    input logic [ACC_W-1:0] c);
    cs_pair_t sum;
    sum.save  = a ^ b ^ c;
    sum.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return sum;
  endfunction

  function automatic cs_pair_t add_pairs(input cs_pair_t x, input cs_pair_t y);
    cs_pair_t first;
    first = add3(x.save, x.carry, y.save);
    return add3(first.save, first.carry, y.carry);
  endfunction

  function automatic cs_low_t resolve_low(input cs_pair_t x);
    cs_low_t          part;
    logic [CHUNK_W:0] sum;
    sum        = {1'b0, x.save[CHUNK_W-1:0]} + {1'b0, x.carry[CHUNK_W-1:0]};
    part.low   = sum[CHUNK_W-1:0];
    part.cin   = sum[CHUNK_W];
    part.save  = x.save[ACC_W-1:CHUNK_W];
    part.carry = x.carry[ACC_W-1:CHUNK_W];
    return part;
  endfunction

  function automatic cs_mid_t resolve_mid(input cs_low_t x);
    cs_mid_t          part;
    logic [CHUNK_W:0] sum;
    sum = {1'b0, x.save[CHUNK_W-1:0]} + {1'b0, x.carry[CHUNK_W-1:0]} + (CHUNK_W + 1)'(x.cin);
    part.low   = {sum[CHUNK_W-1:0], x.low};
    part.cin   = sum[CHUNK_W];
    part.save  = x.save[REST1_W-1:CHUNK_W];
    part.carry = x.carry[REST1_W-1:CHUNK_W];
    return part;
  endfunction

  function automatic logic [ACC_W-1:0] resolve_high(input cs_mid_t x);
    return {x.save + x.carry + REST2_W'(x.cin), x.low};
  endfunction

  // ==========================================================================
  // Matched filter
  // ==========================================================================
  // Accumulator rows keep the bits of acc that reach F = 2^16 acc - c, so
  // two rows placed at bit 16 sum to F modulo 2^64 without a resolve first
  localparam int MF_ROW_W   = MF_F_W - MU_FRAC;
  localparam int MF_CHUNK_W = (MF_F_W + 2) / 3;
  localparam int MF_MID_W   = 2 * MF_CHUNK_W;

  // Constant word on its way down the lane chain
  typedef struct packed {
    logic                  valid;
    logic [TARGET_W-1:0]   target;
    logic                  ok;
    logic [MF_CONST_W-1:0] value;
  } score_mf_const_t;

endpackage
