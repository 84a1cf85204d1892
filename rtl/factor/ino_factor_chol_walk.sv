// ============================================================================
// ino_factor_chol_walk.sv : column walk of the Cholesky step
// ============================================================================

module ino_factor_chol_walk
  import ino_pkg::*;
  import ino_factor_pkg::*;
#(
    parameter  int DET_BANDS    = 64,
    parameter  int WAIT_CYCLES  = 43,
    parameter  int DRAIN_CYCLES = 20,
    localparam int WORK_AW      = $clog2(work_words(DET_BANDS)),
    localparam int COL_W        = $clog2(MAX_DET_BANDS)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_start,
    input  logic               i_flush,
    input  logic               i_lq_store,
    // read of one term
    output logic               o_read,
    output logic               o_held,
    output logic               o_pivot,
    output logic               o_first,
    output logic               o_last,
    output logic [  COL_W-1:0] o_index,
    output logic [WORK_AW-1:0] o_addr,
    // R_j write and column
    output logic               o_write_r,
    output logic [WORK_AW-1:0] o_r_addr,
    output logic [  COL_W-1:0] o_col,
    output logic [  COL_W-1:0] o_lq_row,
    output logic               o_done
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int POS_W = COL_W + 1;
  localparam int LAST_COL = DET_BANDS - 1;
  localparam int COUNT_W = $clog2(max2(WAIT_CYCLES, DRAIN_CYCLES));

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

  // ==========================================================================
  // Column walk
  // ==========================================================================
  // The Lq of a column are checked before any of them is stored. They go to
  // the row cache at their rows' indices, and each is written to the work
  // RAM during the next column, in the slot where that column would have
  // read it, and taken from the cache instead.
  walk_t walk_r;
  walk_t walk_nxt;
  logic  read_go;
  logic  held_go;

  assign read_go = (walk_r.state == ST_PIVOT)
      || ((walk_r.state == ST_ROWS) && (walk_r.pos <= POS_W'(walk_r.col)));
  assign held_go = read_go && (walk_r.col != '0) && (walk_r.pos == POS_W'(walk_r.col) - POS_W'(1));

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

    if (i_lq_store) begin
      walk_nxt.lq_row = walk_r.lq_row + 1'b1;
    end

    if (i_flush) begin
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
  // Reads and writes
  // ==========================================================================
  // A held Lq of the pivot row sits at the column's own index, one of a
  // later row at that row's index.
  always_comb begin
    o_index = walk_r.pos[COL_W-1:0];
    if (held_go) begin
      o_index = (walk_r.state == ST_PIVOT) ? walk_r.col : walk_r.row;
    end
  end

  assign o_read = read_go;
  assign o_held = held_go;
  assign o_pivot = (walk_r.state == ST_PIVOT);
  assign o_first = (walk_r.pos == '0);
  assign o_last = (walk_r.pos == POS_W'(walk_r.col));
  assign o_addr    = ((walk_r.state == ST_PIVOT) ? walk_r.col_base : walk_r.row_base)
      + WORK_AW'(walk_r.pos);

  assign o_write_r = (walk_r.state == ST_DRAIN) && (walk_r.count == COUNT_W'(DRAIN_CYCLES - 1));
  assign o_r_addr = walk_r.col_base + WORK_AW'(walk_r.col);
  assign o_col = walk_r.col;
  assign o_lq_row = walk_r.lq_row;
  assign o_done = (walk_r.state == ST_DONE);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_state_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_r.state <= ST_DONE);

  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && walk_r.state == ST_DONE |=> walk_r.state == ST_IDLE);

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start && !i_flush |-> walk_r.state == ST_IDLE);
`endif

endmodule
