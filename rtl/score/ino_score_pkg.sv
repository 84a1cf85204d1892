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
  localparam int PAIR_W       = PROD_W + 1;    // sum of two products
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

  typedef struct packed {
    logic                              valid;
    logic                              first;
    logic                              ok;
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
  // Wide adders
  // ==========================================================================
  // Synthesis maps + to a ripple-carry adder, which misses 533 MHz past about
  // 40 bits. Wide sums are built from carry-select blocks instead. Callers
  // extend their operands to ADD_W and keep the low bits they need, and the
  // unused upper logic is removed in synthesis.
  localparam int ADD_W      = 64;
  localparam int ADD_BLOCK  = 16;
  localparam int ADD_BLOCKS = ADD_W / ADD_BLOCK;

  function automatic logic [ADD_W-1:0] wide_add(input logic [ADD_W-1:0] a,
                                                input logic [ADD_W-1:0] b);
    logic [ADD_W-1:0] sum;
    logic             carry;
    sum   = '0;
    carry = 1'b0;
    for (int k = 0; k < ADD_BLOCKS; k++) begin
      logic [ADD_BLOCK:0] sum_0;
      logic [ADD_BLOCK:0] sum_1;
      sum_0 = {1'b0, a[k*ADD_BLOCK+:ADD_BLOCK]} + {1'b0, b[k*ADD_BLOCK+:ADD_BLOCK]};
      sum_1 = {1'b0, a[k*ADD_BLOCK+:ADD_BLOCK]} + {1'b0, b[k*ADD_BLOCK+:ADD_BLOCK]} + 1'b1;
      sum[k*ADD_BLOCK+:ADD_BLOCK] = carry ? sum_1[ADD_BLOCK-1:0] : sum_0[ADD_BLOCK-1:0];
      carry = carry ? sum_1[ADD_BLOCK] : sum_0[ADD_BLOCK];
    end
    return sum;
  endfunction

  // Three operands, one carry-save level ahead of the carry-select adder
  function automatic logic [ADD_W-1:0] wide_add3(input logic [ADD_W-1:0] a,
                                                 input logic [ADD_W-1:0] b,
                                                 input logic [ADD_W-1:0] c);
    logic [ADD_W-1:0] save;
    logic [ADD_W-1:0] carry;
    save  = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
    return wide_add(save, carry);
  endfunction

endpackage
