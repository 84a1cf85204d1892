// ============================================================================
// tb_seg_model.sv : scatter fields of the segment schedule
// ============================================================================

module tb_seg_model
  import ino_pkg::*;
#(
    parameter int PIXELS      = 16,
    parameter int LANES       = 1,
    parameter int BLOCK_LINES = 2,
    parameter int SEGMENTS    = 1
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  sched_t     i_sched,
    input  logic       i_block_first,
    input  logic       i_segmented,
    output seg_sched_t o_seg
);

  localparam int SLOTS = slots_per_line(PIXELS, LANES);

  // --------------------------------------------------------------------------
  // Line in block and mode of the line
  // --------------------------------------------------------------------------
  int   line_r;
  logic segmented_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_r      <= 0;
      segmented_r <= 1'b0;
    end else if (i_sched.line_start) begin
      line_r      <= i_block_first ? 0 : line_r + 1;
      segmented_r <= i_segmented;
    end
  end

  // --------------------------------------------------------------------------
  // Fields of pixel slot q - 2
  // --------------------------------------------------------------------------
  // Slots outside the line carry ones, so that a unit that takes them shows up.
  always_comb begin
    int pixel_slot;
    int seg;
    int first;
    int length;
    int left;
    o_seg           = '0;
    o_seg.segmented = segmented_r;
    o_seg.last_seg  = segmented_r ? SEGMENT_W'(SEGMENTS - 1) : '0;
    pixel_slot      = int'(i_sched.slot) - 2;
    if (pixel_slot < 0 || pixel_slot >= SLOTS) begin
      o_seg.scat_seg   = '1;
      o_seg.scat_first = 1'b1;
      o_seg.scat_last  = 1'b1;
      o_seg.scat_odd   = 1'b0;
    end else begin
      seg    = 0;
      first  = 0;
      length = SLOTS;
      if (segmented_r) begin
        for (int g = 0; g < SEGMENTS; g++) begin
          if (pixel_slot >= seg_first_slot(SLOTS, SEGMENTS, g)) begin
            seg    = g;
            first  = seg_first_slot(SLOTS, SEGMENTS, g);
            length = seg_slots(SLOTS, SEGMENTS, g);
          end
        end
      end
      left             = first + length - pixel_slot + (BLOCK_LINES - 1 - line_r) * length;
      o_seg.scat_seg   = SEGMENT_W'(seg);
      o_seg.scat_first = pixel_slot == first;
      o_seg.scat_last  = pixel_slot == first + length - 1;
      o_seg.scat_odd   = left % 2 == 1;
    end
  end

endmodule
