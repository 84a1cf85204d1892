// ============================================================================
// ino_scatter_lane.sv : one pixel's products for the scatter
// ============================================================================

module ino_scatter_lane
  import ino_pkg::*;
#(
    parameter  int DET_BANDS  = 64,
    localparam int BAND_IDX_W = $clog2(MAX_DET_BANDS),
    localparam int PROD_W     = 2 * X_W
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_d_valid,
    input  logic                                  i_pix,
    input  logic [ DET_BANDS-1:0][       X_W-1:0] i_x,
    input  logic                                  i_incl_valid,
    input  logic                                  i_incl,
    input  logic                                  i_load,
    input  logic [STAT_LANES-1:0][BAND_IDX_W-1:0] i_row,
    input  logic [STAT_LANES-1:0][BAND_IDX_W-1:0] i_col,
    input  logic [STAT_LANES-1:0]                 i_col_one,
    input  logic [STAT_LANES-1:0]                 i_entry_en,
    output logic                                  o_incl,
    output logic [STAT_LANES-1:0][    PROD_W-1:0] o_prod
);

  // --------------------------------------------------------------------------
  // Capture and working copies
  // --------------------------------------------------------------------------
  logic [DET_BANDS-1:0][X_W-1:0] capture_x_r;
  logic [DET_BANDS-1:0][X_W-1:0] work_x_r;
  logic                          capture_pix_r;
  logic                          capture_incl_r;
  logic                          work_incl_r;

  always_ff @(posedge i_clk) begin
    if (i_d_valid) begin
      capture_x_r <= i_x;
    end
    if (i_load) begin
      work_x_r <= capture_x_r;
    end
  end

  // A slot start clears the capture, so a lane that got no pixel adds zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_pix_r  <= 1'b0;
      capture_incl_r <= 1'b0;
      work_incl_r    <= 1'b0;
    end else begin
      if (i_d_valid) begin
        capture_pix_r  <= i_pix;
        capture_incl_r <= 1'b0;
      end else if (i_incl_valid) begin
        capture_incl_r <= i_incl & capture_pix_r;
      end else if (i_load) begin
        capture_pix_r  <= 1'b0;
        capture_incl_r <= 1'b0;
      end
      if (i_load) begin
        work_incl_r <= capture_incl_r;
      end
    end
  end

  assign o_incl = work_incl_r;

  // --------------------------------------------------------------------------
  // Operand select and products
  // --------------------------------------------------------------------------
  localparam int BAND_SLOTS = 1 << BAND_IDX_W;

  logic [STAT_LANES-1:0][X_W-1:0] operand_a_r;
  logic [STAT_LANES-1:0][X_W-1:0] operand_b_r;
  logic [BAND_SLOTS-1:0][X_W-1:0] work_x_read;

  // Bands past DET_BANDS read zero
  assign work_x_read = (BAND_SLOTS * X_W)'(work_x_r);

  for (genvar n = 0; n < STAT_LANES; n++) begin : g_value
    always_ff @(posedge i_clk) begin
      operand_a_r[n] <= (i_entry_en[n] && work_incl_r) ? work_x_read[i_row[n]] : '0;
      operand_b_r[n] <= i_col_one[n] ? X_W'(1) : work_x_read[i_col[n]];
    end

    ino_mul #(
        .A_W    (X_W),
        .B_W    (X_W),
        .SIGNED (0),
        .LATENCY(MUL_LAT)
    ) u_mul (
        .i_clk(i_clk),
        .i_a  (operand_a_r[n]),
        .i_b  (operand_b_r[n]),
        .o_p  (o_prod[n])
    );
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar n = 0; n < STAT_LANES; n++) begin : g_check
    a_row_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_entry_en[n] |-> (int'(i_row[n]) < DET_BANDS && int'(i_col[n]) < DET_BANDS));
  end

  a_load_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_load && (i_d_valid || i_incl_valid)));
`endif

endmodule
