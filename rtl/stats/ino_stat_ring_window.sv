// ============================================================================
// ino_stat_ring_window.sv : ring window sums and live set summary
// ============================================================================

module ino_stat_ring_window
  import ino_pkg::*;
#(
    parameter  int WINDOW_BLOCKS = 8,
    localparam int ENTRIES       = WINDOW_BLOCKS + 2,
    localparam int WIN_W         = STAT_W + 4
) (
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,
    // live set from the snapshot
    input  logic        [          ENTRIES-1:0]                   i_live,
    input  logic        [          BLOCK_W-1:0]                   i_snap_block,
    input  ring_entry_t [          ENTRIES-1:0]                   i_entry,
    input  logic        [          ENTRIES-1:0][RING_COUNT_W-1:0] i_live_count,
    // entry RAM reads
    input  logic                                                  i_win_rd,
    input  logic        [          ENTRIES-1:0]                   i_win_hit,
    input  logic        [          ENTRIES-1:0]                   i_ram_rvalid,
    input  logic        [          ENTRIES-1:0][ RING_WORD_W-1:0] i_ram_rdata,
    input  logic        [          ENTRIES-1:0]                   i_ram_rerr,
    // window read-out
    output logic                                                  o_win_valid,
    output logic        [       STAT_LANES-1:0][       WIN_W-1:0] o_win_data,
    output logic                                                  o_win_err,
    output logic        [                 31:0]                   o_win_count,
    output logic        [MAX_WINDOW_BLOCKS-1:0]                   o_win_mask,
    output logic        [                  3:0]                   o_win_blocks
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int WIN_TREE_STAGES = $clog2(MAX_RING_ENTRIES);
  localparam int WIN_LEAVES = 1 << WIN_TREE_STAGES;
  // Window data follows i_win_rd by this many cycles
  localparam int WIN_RD_LAT = EDAC_RD_LAT + 1 + WIN_TREE_STAGES;

  // ==========================================================================
  // Window live set summary
  // ==========================================================================
  // The count is summed over two cycles, pairs of entries first, and the
  // mask and block count are delayed to match, so that all three always
  // describe one live set. The counts of a pair are summed ungated and the
  // live flags pick the sum, one count or zero behind the adder.
  localparam int COUNT_PAIRS = (ENTRIES + 1) / 2;
  localparam int PAIR_W = RING_COUNT_W + 1;
  localparam int COUNT_SUM_W = RING_COUNT_W + $clog2(ENTRIES);
  localparam int COUNT_LEAVES = 8;

  logic [      COUNT_PAIRS-1:0][            1:0] pair_live;
  logic [      COUNT_PAIRS-1:0][     PAIR_W-1:0] pair_count_r;
  logic [     COUNT_LEAVES-1:0][COUNT_SUM_W-1:0] count_leaf;
  logic [                  3:0][COUNT_SUM_W-1:0] count_four;
  logic [                  1:0][COUNT_SUM_W-1:0] count_two;
  logic [      COUNT_SUM_W-1:0]                  count_sum;
  logic [          BLOCK_W-1:0]                  live_age;
  logic [MAX_WINDOW_BLOCKS-1:0]                  mask_sum;
  logic [                  3:0]                  blocks_sum;
  logic [MAX_WINDOW_BLOCKS-1:0]                  mask_sum_r;
  logic [                  3:0]                  blocks_sum_r;

  always_comb begin
    pair_live = '0;
    for (int p = 0; p < COUNT_PAIRS; p++) begin
      pair_live[p][0] = i_live[2*p];
      if (2 * p + 1 < ENTRIES) begin
        pair_live[p][1] = i_live[2*p+1];
      end
    end
  end

  always_comb begin
    mask_sum   = '0;
    blocks_sum = '0;
    live_age   = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      live_age = i_snap_block - i_entry[e].block;
      if (i_live[e]) begin
        blocks_sum = blocks_sum + 1'b1;
        mask_sum[WINDOW_BLOCKS-int'(live_age)] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_count_r <= '0;
      mask_sum_r   <= '0;
      blocks_sum_r <= '0;
    end else begin
      for (int p = 0; p < COUNT_PAIRS; p++) begin
        if (2 * p + 1 < ENTRIES) begin
          case (pair_live[p])
            2'b11:   pair_count_r[p] <= PAIR_W'(i_live_count[2*p]) + PAIR_W'(i_live_count[2*p+1]);
            2'b01:   pair_count_r[p] <= PAIR_W'(i_live_count[2*p]);
            2'b10:   pair_count_r[p] <= PAIR_W'(i_live_count[2*p+1]);
            default: pair_count_r[p] <= '0;
          endcase
        end else begin
          pair_count_r[p] <= pair_live[p][0] ? PAIR_W'(i_live_count[2*p]) : '0;
        end
      end
      mask_sum_r   <= mask_sum;
      blocks_sum_r <= blocks_sum;
    end
  end

  // Three adder levels at most, for up to eight pairs
  always_comb begin
    count_leaf = '0;
    for (int p = 0; p < COUNT_PAIRS; p++) begin
      count_leaf[p] = COUNT_SUM_W'(pair_count_r[p]);
    end
    for (int k = 0; k < 4; k++) begin
      count_four[k] = count_leaf[2*k] + count_leaf[2*k+1];
    end
    for (int k = 0; k < 2; k++) begin
      count_two[k] = count_four[2*k] + count_four[2*k+1];
    end
    count_sum = count_two[0] + count_two[1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_win_count  <= '0;
      o_win_mask   <= '0;
      o_win_blocks <= '0;
    end else begin
      o_win_count  <= 32'(count_sum);
      o_win_mask   <= mask_sum_r;
      o_win_blocks <= blocks_sum_r;
    end
  end

  // ==========================================================================
  // Window sum
  // ==========================================================================
  // Each value is summed in a low and a high half, so that no carry runs
  // over more than half a value in one cycle. The low halves are paired at
  // the leaves and their tree runs a stage ahead. Each low sum passes its
  // carry, registered, to the high sum of the same leaves a stage later.
  localparam int WIN_HALF_W = WIN_W / 2;
  localparam int PART_LO_W = WIN_HALF_W / 2;
  localparam int PART_HI_W = WIN_HALF_W - PART_LO_W;

  logic [  EDAC_RD_LAT-1:0][   ENTRIES-1:0] win_en_d;
  logic [   WIN_RD_LAT-1:0]                 win_valid_d;
  logic [WIN_TREE_STAGES:0]                 win_err_d;
  logic [   STAT_LANES-1:0][WIN_HALF_W-1:0] win_leaf_lo  [     WIN_LEAVES];
  logic [   STAT_LANES-1:0][WIN_HALF_W-1:0] win_lo       [WIN_TREE_STAGES] [WIN_LEAVES/2];
  logic [   STAT_LANES-1:0]                 win_carry    [WIN_TREE_STAGES] [WIN_LEAVES/2];
  logic [   STAT_LANES-1:0][WIN_HALF_W-1:0] win_hi       [WIN_TREE_STAGES] [  WIN_LEAVES];
  logic [   STAT_LANES-1:0][WIN_HALF_W-1:0] win_lo_out_r;
  logic [   STAT_LANES-1:0][WIN_HALF_W-1:0] win_hi_out_r;

  // Half sum with its carry out on top. The upper part is summed for either
  // carry out of the lower part and picked by it, because a ripple over the
  // whole half misses the clock. Low and high halves both take it.
  function automatic logic [WIN_HALF_W:0] half_sum(
      input logic [WIN_HALF_W-1:0] a, input logic [WIN_HALF_W-1:0] b, input logic carry);
    logic [PART_LO_W:0] lower;
    logic [PART_HI_W:0] upper_0;
    logic [PART_HI_W:0] upper_1;

    lower   = (PART_LO_W + 1)'(a[PART_LO_W-1:0]) + (PART_LO_W + 1)'(b[PART_LO_W-1:0])
              + (PART_LO_W + 1)'(carry);
    upper_0 = (PART_HI_W + 1)'(a[WIN_HALF_W-1:PART_LO_W])
              + (PART_HI_W + 1)'(b[WIN_HALF_W-1:PART_LO_W]);
    upper_1 = (PART_HI_W + 1)'(a[WIN_HALF_W-1:PART_LO_W])
              + (PART_HI_W + 1)'(b[WIN_HALF_W-1:PART_LO_W]) + (PART_HI_W + 1)'(1);
    return {lower[PART_LO_W] ? upper_1 : upper_0, lower[PART_LO_W-1:0]};
  endfunction

  // A high half drops the carry out
  function automatic logic [WIN_HALF_W-1:0] high_sum(
      input logic [WIN_HALF_W-1:0] a, input logic [WIN_HALF_W-1:0] b, input logic carry);
    return WIN_HALF_W'(half_sum(a, b, carry));
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_en_d    <= '0;
      win_valid_d <= '0;
      win_err_d   <= '0;
    end else begin
      win_en_d <= {win_en_d[EDAC_RD_LAT-2:0], i_win_hit};
      win_valid_d <= {win_valid_d[WIN_RD_LAT-2:0], i_win_rd};
      win_err_d <= {
        win_err_d[WIN_TREE_STAGES-1:0], |(win_en_d[EDAC_RD_LAT-1] & i_ram_rerr & i_ram_rvalid)
      };
    end
  end

  // Leaves
  // Low halves are summed ungated and the enables pick the sum, one half or
  // zero behind the adder, to keep their wide fan-out off the carry path.
  logic [WIN_LEAVES-1:0] win_leaf_en;

  for (genvar k = 0; k < WIN_LEAVES; k++) begin : g_win_leaf
    if (k < ENTRIES) begin : g_used
      assign win_leaf_en[k] = win_en_d[EDAC_RD_LAT-1][k];

      always_comb begin
        for (int n = 0; n < STAT_LANES; n++) begin
          win_leaf_lo[k][n] = i_ram_rdata[k][STAT_W*n+:WIN_HALF_W];
        end
      end

      always_ff @(posedge i_clk) begin
        for (int n = 0; n < STAT_LANES; n++) begin
          win_hi[0][k][n] <= win_en_d[EDAC_RD_LAT-1][k]
                             ? WIN_HALF_W'(i_ram_rdata[k][STAT_W*n+WIN_HALF_W+:STAT_W-WIN_HALF_W])
                             : '0;
        end
      end
    end else begin : g_pad
      assign win_leaf_en[k] = 1'b0;
      assign win_leaf_lo[k] = '0;
      assign win_hi[0][k]   = '0;
    end
  end

  // Low halves, paired at the leaves
  for (genvar k = 0; k < WIN_LEAVES / 2; k++) begin : g_win_lo_leaf
    logic [1:0] pair_en;

    assign pair_en = {win_leaf_en[2*k+1], win_leaf_en[2*k]};

    always_ff @(posedge i_clk) begin
      for (int n = 0; n < STAT_LANES; n++) begin
        case (pair_en)
          2'b11: begin
            {win_carry[0][k][n], win_lo[0][k][n]} <=
                half_sum(win_leaf_lo[2*k][n], win_leaf_lo[2*k+1][n], 1'b0);
          end
          2'b01: begin
            {win_carry[0][k][n], win_lo[0][k][n]} <= {1'b0, win_leaf_lo[2*k][n]};
          end
          2'b10: begin
            {win_carry[0][k][n], win_lo[0][k][n]} <= {1'b0, win_leaf_lo[2*k+1][n]};
          end
          default: begin
            {win_carry[0][k][n], win_lo[0][k][n]} <= '0;
          end
        endcase
      end
    end
  end

  for (genvar s = 1; s < WIN_TREE_STAGES; s++) begin : g_win_lo
    for (genvar k = 0; k < (WIN_LEAVES >> (s + 1)); k++) begin : g_node
      always_ff @(posedge i_clk) begin
        for (int n = 0; n < STAT_LANES; n++) begin
          {win_carry[s][k][n], win_lo[s][k][n]} <=
              half_sum(win_lo[s-1][2*k][n], win_lo[s-1][2*k+1][n], 1'b0);
        end
      end
    end
  end

  // High halves, each with the carry of the same leaves' low sum
  for (genvar s = 1; s < WIN_TREE_STAGES; s++) begin : g_win_hi
    for (genvar k = 0; k < (WIN_LEAVES >> s); k++) begin : g_node
      always_ff @(posedge i_clk) begin
        for (int n = 0; n < STAT_LANES; n++) begin
          win_hi[s][k][n] <=
              high_sum(win_hi[s-1][2*k][n], win_hi[s-1][2*k+1][n], win_carry[s-1][k][n]);
        end
      end
    end
  end

  // Last stage
  always_ff @(posedge i_clk) begin
    for (int n = 0; n < STAT_LANES; n++) begin
      win_lo_out_r[n] <= win_lo[WIN_TREE_STAGES-1][0][n];
      win_hi_out_r[n] <= high_sum(
          win_hi[WIN_TREE_STAGES-1][0][n],
          win_hi[WIN_TREE_STAGES-1][1][n],
          win_carry[WIN_TREE_STAGES-1][0][n]
      );
    end
  end

  always_comb begin
    for (int n = 0; n < STAT_LANES; n++) begin
      o_win_data[n] = {win_hi_out_r[n], win_lo_out_r[n]};
    end
  end

  assign o_win_valid = win_valid_d[WIN_RD_LAT-1];
  assign o_win_err   = win_err_d[WIN_TREE_STAGES];

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (WIN_W % 2 != 0) begin : g_window_width_odd
    $error("window sum width %0d does not split into equal halves", WIN_W);
  end

  if (COUNT_PAIRS > COUNT_LEAVES) begin : g_count_tree_small
    $error("window count tree has %0d leaves for %0d pairs", COUNT_LEAVES, COUNT_PAIRS);
  end

`ifndef SYNTHESIS
  a_window_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_win_blocks) <= WINDOW_BLOCKS);
`endif

endmodule
