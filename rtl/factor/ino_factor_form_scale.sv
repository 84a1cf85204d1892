// ============================================================================
// ino_factor_form_scale.sv : shared exponent, diagonal load and scaled Am
// ============================================================================

module ino_factor_form_scale
  import ino_pkg::*;
  import ino_factor_pkg::*;
#(
    parameter  int DET_BANDS = 64,
    localparam int WORK_AW   = $clog2(work_words(DET_BANDS))
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  logic                      i_run,
    // schedule
    input  logic                      i_set_exp,
    input  logic                      i_set_max,
    input  logic                      i_set_load,
    input  logic        [SHIFT_W-1:0] i_load_shift,
    // entry A
    input  logic signed [ FACC_W-1:0] i_a,
    input  logic                      i_a_valid,
    input  logic                      i_a_form,
    input  logic                      i_a_diag,
    input  logic        [WORK_AW-1:0] i_a_entry,
    // Am write
    output logic                      o_am_valid,
    output logic        [WORK_AW-1:0] o_am_entry,
    output logic        [ WORK_W-1:0] o_am_data,
    output logic signed [ FEXP_W-1:0] o_e
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int HALF_W = FACC_W / 2;
  localparam int LOAD_LOW_W = WORK_W / 2;
  localparam int LOAD_HIGH_W = WORK_W - LOAD_LOW_W;

  // Scaling shifts A << LEFT_MAX right by 2 * half, where e = 2 * half - LEFT_MAX
  localparam int E_TARGET = 29;
  localparam int LEFT_MAX = E_TARGET - 1;
  localparam int WIDE_W = FACC_W + LEFT_MAX;
  localparam int HALF_SH_W = $clog2((FACC_W + LEFT_MAX) / 2);
  localparam int BITLEN_W = $clog2(FACC_W + 1);

  // The largest diagonal is scaled over two cycles, by 8 bits a step of
  // half's upper bits and then by 2 bits a step of its low FINE_W bits,
  // because half_r also drives the step 2 shifter and its selects are slow
  localparam int FINE_W = 2;
  localparam int COARSE_W = WORK_W + 2 * ((1 << FINE_W) - 1);

  // ==========================================================================
  // Types
  // ==========================================================================
  typedef struct packed {
    logic               valid;
    logic               diag;
    logic [WORK_AW-1:0] entry;
  } write_tag_t;

  // ==========================================================================
  // Functions
  // ==========================================================================
  function automatic logic [BITLEN_W-1:0] bit_length(input logic [FACC_W-1:0] value);
    logic [BITLEN_W-1:0] length;
    length = '0;
    for (int k = 0; k < FACC_W; k++) begin
      if (value[k]) begin
        length = BITLEN_W'(k + 1);
      end
    end
    return length;
  endfunction

  // A >> e for e = 2 * half - LEFT_MAX, low WORK_W bits
  function automatic logic [WORK_W-1:0] scale(input logic signed [FACC_W-1:0] value,
                                              input logic [HALF_SH_W-1:0] half);
    logic signed [WIDE_W-1:0] wide;
    wide = {value, LEFT_MAX'(0)};
    wide = wide >>> {half, 1'b0};
    return wide[WORK_W-1:0];
  endfunction

  // The same shift by the upper bits of half alone, low COARSE_W bits
  function automatic logic [COARSE_W-1:0] scale_coarse(
      input logic signed [FACC_W-1:0] value, input logic [HALF_SH_W-FINE_W-1:0] half_coarse);
    logic signed [WIDE_W-1:0] wide;
    wide = {value, LEFT_MAX'(0)};
    wide = wide >>> {half_coarse, (FINE_W + 1)'(0)};
    return wide[COARSE_W-1:0];
  endfunction

  // ==========================================================================
  // Step 1: largest diagonal, exponent and load
  // ==========================================================================
  logic signed [   FACC_W-1:0] max_r;
  logic signed [   FACC_W-1:0] candidate_r;
  logic                        cmp_valid_r;
  logic                        high_greater_r;
  logic                        high_equal_r;
  logic                        low_greater_r;
  logic        [ BITLEN_W-1:0] max_length;
  logic        [HALF_SH_W-1:0] half_nxt;
  logic        [HALF_SH_W-1:0] half_r;
  logic signed [   FEXP_W-1:0] e_r;
  logic        [ COARSE_W-1:0] max_coarse_r;
  logic        [   FINE_W-1:0] max_fine_r;
  logic        [   WORK_W-1:0] max_am;
  logic        [   WORK_W-1:0] load_r;

  // Compare split at bit 36, select in the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      cmp_valid_r <= 1'b0;
    end else begin
      cmp_valid_r <= i_a_valid && !i_a_form;
    end
    candidate_r    <= i_a;
    high_greater_r <= $signed(i_a[FACC_W-1:HALF_W]) > $signed(max_r[FACC_W-1:HALF_W]);
    high_equal_r   <= i_a[FACC_W-1:HALF_W] == max_r[FACC_W-1:HALF_W];
    low_greater_r  <= i_a[HALF_W-1:0] > max_r[HALF_W-1:0];
  end

  assign max_length = bit_length(max_r);
  assign half_nxt   = (max_length == '0) ? HALF_SH_W'(LEFT_MAX / 2)
                    : HALF_SH_W'((max_length - BITLEN_W'(E_TARGET - LEFT_MAX)) >> 1);

  // The fine step has its own copy of half's low bits, so that it does
  // not load the step 2 shifter's select nets
  assign max_am = WORK_W'(max_coarse_r >> {max_fine_r, 1'b0});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      max_r        <= '0;
      half_r       <= '0;
      e_r          <= '0;
      max_coarse_r <= '0;
      max_fine_r   <= '0;
      load_r       <= '0;
    end else begin
      if (i_start) begin
        max_r <= '0;
      end else if (cmp_valid_r && (high_greater_r || (high_equal_r && low_greater_r))) begin
        max_r <= candidate_r;
      end
      if (i_set_exp) begin
        half_r <= half_nxt;
        e_r    <= FEXP_W'({half_nxt, 1'b0}) - FEXP_W'(LEFT_MAX);
      end
      if (i_set_max) begin
        max_coarse_r <= scale_coarse(max_r, half_r[HALF_SH_W-1:FINE_W]);
        max_fine_r   <= half_r[FINE_W-1:0];
      end
      if (i_set_load) begin
        load_r <= max_am >> i_load_shift;
      end
    end
  end

  assign o_e = e_r;

  // ==========================================================================
  // Step 2: scale
  // ==========================================================================
  logic       [WORK_W-1:0] am_r;
  write_tag_t              am_tag_r;

  always_ff @(posedge i_clk) begin
    am_r <= scale(i_a, half_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      am_tag_r <= '0;
    end else begin
      am_tag_r.valid <= i_a_valid && i_a_form;
      am_tag_r.diag  <= i_a_diag;
      am_tag_r.entry <= i_a_entry;
    end
  end

  // ==========================================================================
  // Step 2: diagonal load, added in two halves
  // ==========================================================================
  logic       [     WORK_W-1:0] addend;
  logic       [   LOAD_LOW_W:0] load_low_add;
  logic       [ LOAD_LOW_W-1:0] load_low_r;
  logic                         load_carry_r;
  logic       [LOAD_HIGH_W-1:0] load_am_high_r;
  logic       [LOAD_HIGH_W-1:0] load_add_high_r;
  logic       [  LOAD_HIGH_W:0] load_high_add;
  write_tag_t                   load_tag_r;

  assign addend       = am_tag_r.diag ? load_r : '0;
  assign load_low_add = {1'b0, am_r[LOAD_LOW_W-1:0]} + {1'b0, addend[LOAD_LOW_W-1:0]};

  always_ff @(posedge i_clk) begin
    load_low_r      <= load_low_add[LOAD_LOW_W-1:0];
    load_carry_r    <= load_low_add[LOAD_LOW_W];
    load_am_high_r  <= am_r[WORK_W-1:LOAD_LOW_W];
    load_add_high_r <= addend[WORK_W-1:LOAD_LOW_W];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      load_tag_r <= '0;
    end else begin
      load_tag_r <= am_tag_r;
    end
  end

  assign load_high_add = {1'b0, load_am_high_r} + {1'b0, load_add_high_r}
                       + (LOAD_HIGH_W + 1)'(load_carry_r);

  assign o_am_valid = load_tag_r.valid;
  assign o_am_entry = load_tag_r.entry;
  assign o_am_data = {load_high_add[LOAD_HIGH_W-1:0], load_low_r};

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Range faults, taken by the pass check of ino_factor_form
  logic signed [WIDE_W-1:0] check_wide;
  logic                     check_am_fits;
  logic                     check_over;

  always_comb begin
    check_wide = {i_a, LEFT_MAX'(0)};
    check_wide = check_wide >>> {half_r, 1'b0};
    check_am_fits = check_wide[WIDE_W-1:WORK_W-1] == '0 || check_wide[WIDE_W-1:WORK_W-1] == '1;
    check_over    = (i_a_valid && i_a_form && !check_am_fits)
                 || (am_tag_r.valid && am_tag_r.diag && am_r[WORK_W-1])
                 || (load_tag_r.valid && load_tag_r.diag
                     && load_high_add[LOAD_HIGH_W:LOAD_HIGH_W-1] != '0);
  end

  a_max_after_exp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n ##1 i_set_max |-> $past(
      i_set_exp
  ));

  a_load_after_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n ##1 i_set_load |-> $past(
      i_set_max
  ));
`endif

endmodule
