// ============================================================================
// ino_ram_sp.sv : single-port RAM, flops or ASAP7 macros
// ============================================================================

module ino_ram_sp
  import ino_ram_pkg::*;
#(
    parameter int WORDS  = 256,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // ==========================================================================
  // Mapping
  // ==========================================================================
`ifdef SYNTHESIS
  localparam bit USE_MACROS = (WORDS * WIDTH > RAM_FLOP_MAX_BITS);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  // Behavioural storage, the target of upset injection in simulation
  logic [WIDTH-1:0] mem[0:WORDS-1];

  if (!USE_MACROS) begin : g_flops

    // ========================================================================
    // Flop array
    // ========================================================================
    logic [WIDTH-1:0] rdata_r;

    // Write
    // An array that synthesis keeps in flops takes each word's write enable
    // in one copy for every slice of WRITE_SLICE_W bits. The enable settles
    // late, and static timing found a single net to every bit of a word
    // slow enough to miss the clock, so the copies are kept apart in
    // synthesis and each drives one slice. A larger array is a macro tiling
    // in synthesis, and its model here writes the whole word at once, which
    // keeps simulation fast.
    if (WORDS * WIDTH <= RAM_FLOP_MAX_BITS) begin : g_sliced_write
      localparam int SLICE_W = (WIDTH < WRITE_SLICE_W) ? WIDTH : WRITE_SLICE_W;
      localparam int WRITE_SLICES = ram_ceil_div(WIDTH, SLICE_W);
      localparam int FULL_SLICES = WIDTH / SLICE_W;
      localparam int TAIL_W = WIDTH - FULL_SLICES * SLICE_W;
      localparam int TAIL_PART_W = (TAIL_W > 0) ? TAIL_W : 1;

      (* keep *) logic write_go;
      (* keep *) logic [WORDS-1:0] write_word;
      (* dont_touch *) logic [WRITE_SLICES-1:0] word_write[WORDS];

      assign write_go = i_en && i_we;

      always_comb begin
        for (int w = 0; w < WORDS; w++) begin
          write_word[w] = (i_addr == ADDR_W'(w));
          word_write[w] = {WRITE_SLICES{write_go && write_word[w]}};
        end
      end

      always_ff @(posedge i_clk) begin
        for (int w = 0; w < WORDS; w++) begin
          for (int s = 0; s < FULL_SLICES; s++) begin
            if (word_write[w][s]) begin
              mem[w][s*SLICE_W+:SLICE_W] <= i_wdata[s*SLICE_W+:SLICE_W];
            end
          end
          if (TAIL_W > 0 && word_write[w][WRITE_SLICES-1]) begin
            mem[w][WIDTH-1-:TAIL_PART_W] <= i_wdata[WIDTH-1-:TAIL_PART_W];
          end
        end
      end

    end else begin : g_word_write

      always_ff @(posedge i_clk) begin
        if (i_en && i_we) begin
          mem[i_addr] <= i_wdata;
        end
      end

    end

    // Read select
    // Past the last word of an odd size the select reads zero, so it has no
    // free leaf.
    if (WORDS == (1 << ADDR_W)) begin : g_read_whole

      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          rdata_r <= mem[i_addr];
        end
      end

    end else begin : g_read_padded
      logic [WIDTH-1:0] read_word[1<<ADDR_W];

      for (genvar w = 0; w < (1 << ADDR_W); w++) begin : g_read_word
        if (w < WORDS) begin : g_word
          assign read_word[w] = mem[w];
        end else begin : g_pad
          assign read_word[w] = '0;
        end
      end

      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          rdata_r <= read_word[i_addr];
        end
      end

    end

    assign o_rdata = rdata_r;

  end else begin : g_macros

    // ========================================================================
    // Macro tiling
    // ========================================================================
    localparam int MACRO = ram_macro_choice(WORDS, WIDTH);
    localparam int MACRO_WORDS = MACROS[MACRO].words;
    localparam int MACRO_WIDTH = MACROS[MACRO].width;
    localparam int MACRO_ADDR_W = $clog2(MACRO_WORDS);
    localparam int COLUMNS = ram_ceil_div(WIDTH, MACRO_WIDTH);
    localparam int ROWS = ram_ceil_div(WORDS, MACRO_WORDS);
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int TILED_W = COLUMNS * MACRO_WIDTH;
    localparam int FULL_ADDR_W = MACRO_ADDR_W + ROW_W;
    localparam int SLICES = ram_ceil_div(WIDTH, SELECT_SLICE_W);
    localparam int SELECT_W = ROWS + 1;

    logic [FULL_ADDR_W-1:0] addr;
    logic [      ROW_W-1:0] row;
    logic [       ROWS-1:0] row_select;
    logic [       ROWS-1:0] row_ce;
    logic [       ROWS-1:0] row_we;
    logic [    TILED_W-1:0] wdata;
    logic [    TILED_W-1:0] row_rdata  [  ROWS];
    logic [   SELECT_W-1:0] select_nxt;
    logic [   SELECT_W-1:0] select_r   [SLICES];
    logic [      WIDTH-1:0] read_data;
    logic [      WIDTH-1:0] hold_r;

    assign addr  = FULL_ADDR_W'(i_addr);
    assign row   = (ROWS > 1) ? addr[FULL_ADDR_W-1:MACRO_ADDR_W] : '0;
    assign wdata = TILED_W'(i_wdata);

    // Row decode
    // Enable and write enable are gated per row, so each of them drives
    // the columns of one row only and the address and data nets stay free
    // of decode logic.
    for (genvar r = 0; r < ROWS; r++) begin : g_decode
      assign row_select[r] = (row == ROW_W'(r));
      assign row_ce[r]     = i_en && row_select[r];
      assign row_we[r]     = i_we && row_select[r];
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        ino_ram_macro #(
            .MACRO(MACRO)
        ) u_macro (
            .i_clk  (i_clk),
            .i_ce   (row_ce[r]),
            .i_we   (row_we[r]),
            .i_addr (addr[MACRO_ADDR_W-1:0]),
            .i_wdata(wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .o_rdata(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Output select and hold
    // The macro output is undefined after a write or an idle cycle, so the
    // last read word is held in flops to keep the behaviour of the model.
    // The row is selected by a registered one-hot AND-OR behind the macro
    // outputs, and the held word joins the OR while no row is read.
    //
    // The selects are triplicated, because a wrong select hands the wrapper
    // another word or none, and its write-back would then store that word
    // at the address it read. Each slice of SELECT_SLICE_W output bits has
    // selects of its own, so that a vote drives a small net rather than a
    // buffer tree over the whole word, and the selects still reach the
    // AND-OR ahead of the macro data.
    assign select_nxt = {row_ce & ~row_we, i_en && !i_we};

    for (genvar s = 0; s < SLICES; s++) begin : g_slice
      ino_tmr_reg #(
          .WIDTH      (SELECT_W),
          .RESET_VALUE('0)
      ) u_select_reg (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_en   (1'b1),
          .i_d    (select_nxt),
          .o_q    (select_r[s])
      );
    end

    always_ff @(posedge i_clk) begin
      hold_r <= o_rdata;
    end

    always_comb begin
      for (int i = 0; i < WIDTH; i++) begin
        read_data[i] = hold_r[i] && !select_r[i/SELECT_SLICE_W][0];
        for (int r = 0; r < ROWS; r++) begin
          read_data[i] |= row_rdata[r][i] && select_r[i/SELECT_SLICE_W][r+1];
        end
      end
    end

    assign o_rdata = read_data;

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (int'(i_addr) < WORDS))
  else $error("ino_ram_sp: address %0d past %0d words", i_addr, WORDS);
`endif

endmodule
