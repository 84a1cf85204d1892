// ============================================================================
// ino_factor_form_diff.sv : exact A = n S - s_i s_j
// ============================================================================

module ino_factor_form_diff
  import ino_pkg::*;
  import ino_factor_pkg::*;
#(
    parameter  int DET_BANDS = 64,
    parameter  int S_LOW_W   = $clog2(MAX_BLOCK_LINES * MAX_PIXELS * MAX_WINDOW_BLOCKS + 1) + X_W,
    parameter  int CHUNK_W   = 24,
    localparam int WORK_AW   = $clog2(work_words(DET_BANDS))
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_run,
    // products of one entry
    input  logic signed [FPROD_W-1:0] i_mul_p,
    input  logic                      i_part_low,
    input  logic                      i_part_high,
    input  logic                      i_part_sums,
    input  logic                      i_form,
    input  logic                      i_diag,
    input  logic        [WORK_AW-1:0] i_entry,
    // entry A
    output logic signed [ FACC_W-1:0] o_a,
    output logic                      o_a_valid,
    output logic                      o_a_form,
    output logic                      o_a_diag,
    output logic        [WORK_AW-1:0] o_a_entry
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int CHUNKS = FACC_W / CHUNK_W;
  localparam int SEG_W = CHUNK_W / 2;
  localparam int SEGS = FACC_W / SEG_W;

  // ==========================================================================
  // Types
  // ==========================================================================
  typedef struct packed {
    logic               valid;
    logic               form;
    logic               diag;
    logic [WORK_AW-1:0] entry;
  } entry_tag_t;

  // ==========================================================================
  // Carry-save pair and chunk adder
  // ==========================================================================
  // The products are reduced to a carry-save pair, n S_low + (n S_high << 35)
  // + ~(s_i s_j) + 1. Every SEG_W-bit segment of the pair is added on its
  // own as it is loaded, keeping its generate and propagate bits. The
  // segments then shift down CHUNK_W bits a cycle, the carry passes through
  // two segments and is added in, and A shifts in from the top. A carry
  // never ripples through more than one segment in a cycle. One chunk stage
  // serves every entry, since entries come FORM_PARTS cycles apart.
  logic signed [FPROD_W-1:0]            prod_r;
  logic        [ FACC_W-1:0]            part_low_r;
  logic        [ FACC_W-1:0]            part_high_r;
  logic        [ FACC_W-2:0]            csa_major;
  logic        [ FACC_W-1:0]            pair_sum;
  logic        [ FACC_W-1:0]            pair_carry;
  logic        [   SEGS-1:0][SEG_W-1:0] seg_sum_r;
  logic        [   SEGS-1:0]            seg_gen_r;
  logic        [   SEGS-1:0]            seg_prop_r;
  entry_tag_t  [   CHUNKS:0]            chunk_tag_r;
  logic                                 chunk_in;
  logic                                 chunk_mid;
  logic        [CHUNK_W-1:0]            chunk_add;
  logic                                 chunk_out_r;
  logic signed [ FACC_W-1:0]            a_r;

  always_ff @(posedge i_clk) begin
    prod_r <= i_mul_p;
  end

  assign csa_major = (part_low_r[FACC_W-2:0] & part_high_r[FACC_W-2:0])
                   | (part_low_r[FACC_W-2:0] & ~prod_r[FACC_W-2:0])
                   | (part_high_r[FACC_W-2:0] & ~prod_r[FACC_W-2:0]);
  assign pair_sum = part_low_r ^ part_high_r ^ ~prod_r;
  assign pair_carry = {csa_major, 1'b1};

  always_ff @(posedge i_clk) begin
    if (i_part_low) begin
      part_low_r <= prod_r;
    end
    if (i_part_high) begin
      part_high_r <= prod_r << S_LOW_W;
    end
    if (i_part_sums) begin
      for (int k = 0; k < SEGS; k++) begin
        {seg_gen_r[k], seg_sum_r[k]} <= {1'b0, pair_sum[k*SEG_W+:SEG_W]}
            + {1'b0, pair_carry[k*SEG_W+:SEG_W]};
        seg_prop_r[k] <= &(pair_sum[k*SEG_W+:SEG_W] ^ pair_carry[k*SEG_W+:SEG_W]);
      end
    end else begin
      seg_sum_r  <= seg_sum_r >> CHUNK_W;
      seg_gen_r  <= seg_gen_r >> 2;
      seg_prop_r <= seg_prop_r >> 2;
    end
  end

  assign chunk_in  = chunk_out_r && !chunk_tag_r[0].valid;
  assign chunk_mid = seg_gen_r[0] || (seg_prop_r[0] && chunk_in);
  assign chunk_add = {seg_sum_r[1] + SEG_W'(chunk_mid), seg_sum_r[0] + SEG_W'(chunk_in)};

  always_ff @(posedge i_clk) begin
    chunk_out_r <= seg_gen_r[1] || (seg_prop_r[1] && chunk_mid);
    a_r         <= {chunk_add, a_r[FACC_W-1:CHUNK_W]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      chunk_tag_r <= '0;
    end else begin
      chunk_tag_r[0].valid <= i_part_sums;
      chunk_tag_r[0].form  <= i_form;
      chunk_tag_r[0].diag  <= i_diag;
      chunk_tag_r[0].entry <= i_entry;
      for (int k = 1; k <= CHUNKS; k++) begin
        chunk_tag_r[k] <= chunk_tag_r[k-1];
      end
    end
  end

  assign o_a       = a_r;
  assign o_a_valid = chunk_tag_r[CHUNKS].valid;
  assign o_a_form  = chunk_tag_r[CHUNKS].form;
  assign o_a_diag  = chunk_tag_r[CHUNKS].diag;
  assign o_a_entry = chunk_tag_r[CHUNKS].entry;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (FACC_W % CHUNK_W != 0 || CHUNK_W != 2 * SEG_W) begin : g_bad_chunks
    $error("chunks of %0d bits do not fit the accumulator", CHUNK_W);
  end

`ifndef SYNTHESIS
  logic [CHUNKS-1:0] check_chunks;

  always_comb begin
    for (int k = 0; k < CHUNKS; k++) begin
      check_chunks[k] = chunk_tag_r[k].valid;
    end
  end

  a_one_chunk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(check_chunks));
`endif

endmodule
