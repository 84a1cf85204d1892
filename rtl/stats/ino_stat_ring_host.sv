// ============================================================================
// ino_stat_ring_host.sv : ring diagnostic read and host window
// ============================================================================

module ino_stat_ring_host
  import ino_pkg::*;
#(
    parameter  int DET_BANDS     = 64,
    parameter  int WINDOW_BLOCKS = 8,
    parameter  int SEGMENTS      = 4,
    localparam int ENTRY_WORDS   = entry_words(DET_BANDS, SEGMENTS),
    localparam int ENTRY_AW      = addr_bits(ENTRY_WORDS),
    localparam int ENTRIES       = WINDOW_BLOCKS + 2
) (
    input  logic                                                          i_clk,
    input  logic                                                          i_rst_n,
    input  host_req_t                                                     i_host_req,
    output host_rsp_t                                                     o_host_rsp,
    input  ring_entry_t [ ENTRIES-1:0]                                    i_entry,
    input  logic        [ ENTRIES-1:0][   SEGMENTS-1:0][RING_COUNT_W-1:0] i_count,
    input  logic        [ ENTRIES-1:0][   SEGMENTS-1:0]                   i_dead,
    // entry RAM access, taken when no owner uses the entry
    input  logic        [ ENTRIES-1:0]                                    i_owner_busy,
    output logic        [ ENTRIES-1:0]                                    o_diag_hit,
    output logic        [ENTRY_AW-1:0]                                    o_diag_word,
    input  logic        [ ENTRIES-1:0][RING_WORD_W-1:0]                   i_ram_rdata,
    input  logic        [ ENTRIES-1:0]                                    i_ram_rerr
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int ENTRY_W = $clog2(ENTRIES);

  localparam logic [15:0] ADDR_TABLE = 16'h0000;
  localparam logic [15:0] ADDR_COUNT = 16'h0040;
  localparam logic [15:0] ADDR_DIAG_SEL = 16'h0100;
  localparam logic [15:0] ADDR_DIAG_STATUS = 16'h0104;
  localparam logic [15:0] ADDR_DIAG_DATA = 16'h0108;
  localparam logic [15:0] ADDR_DEAD = 16'h0180;
  localparam logic [15:0] ADDR_SEG_COUNT = 16'h0400;
  localparam int SEL_WORD_LSB = 16;
  localparam int SEL_WORD_W = 13;
  localparam int DIAG_PIECES = RING_WORD_W / AXIL_DATA_W;

  // ==========================================================================
  // Read views
  // ==========================================================================
  // Indexed reads go through these copies, zero-filled up to the full range
  // of their index, so that no read can pass the end of an array. The view
  // of the diagnostic data follows its register.
  localparam int ENTRY_CODES = 1 << ENTRY_W;
  localparam int HOST_CODES = 16;
  localparam int DIAG_CODES = 8;

  logic        [ENTRY_CODES-1:0][ RING_WORD_W-1:0]                   rdata_view;
  logic        [ENTRY_CODES-1:0]                                     rerr_view;
  ring_entry_t [ HOST_CODES-1:0]                                     entry_view;
  logic        [ HOST_CODES-1:0][MAX_SEGMENTS-1:0]                   dead_view;
  logic        [ HOST_CODES-1:0][MAX_SEGMENTS-1:0][RING_COUNT_W-1:0] count_view;

  assign rdata_view = (ENTRY_CODES * RING_WORD_W)'(i_ram_rdata);
  assign rerr_view  = ENTRY_CODES'(i_ram_rerr);
  assign entry_view = (HOST_CODES * $bits(ring_entry_t))'(i_entry);

  always_comb begin
    dead_view  = '0;
    count_view = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      dead_view[e]  = MAX_SEGMENTS'(i_dead[e]);
      count_view[e] = (MAX_SEGMENTS * RING_COUNT_W)'(i_count[e]);
    end
  end

  // ==========================================================================
  // Diagnostic read
  // ==========================================================================
  logic [    ENTRY_W-1:0] diag_entry_r;
  logic [   ENTRY_AW-1:0] diag_word_r;
  logic                   diag_busy_r;
  logic                   diag_done_r;
  logic                   diag_err_r;
  logic [EDAC_RD_LAT-1:0] diag_pipe_r;
  logic [RING_WORD_W-1:0] diag_data_r;
  logic [    ENTRIES-1:0] diag_hit;
  logic                   diag_issue;
  logic                   diag_sel_ok;
  logic [            3:0] host_entry;
  logic [ SEL_WORD_W-1:0] host_word;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      diag_hit[e] = diag_busy_r && diag_entry_r == ENTRY_W'(e) && !i_owner_busy[e];
    end
    diag_issue  = |diag_hit;
    host_entry  = i_host_req.wdata[3:0];
    host_word   = i_host_req.wdata[SEL_WORD_LSB+:SEL_WORD_W];
    diag_sel_ok = int'(host_entry) < ENTRIES && int'(host_word) < ENTRY_WORDS;
  end

  logic host_diag_write;
  assign host_diag_write = i_host_req.req && i_host_req.we && i_host_req.addr == ADDR_DIAG_SEL;

  // A new select drops a read still in flight, whose data would otherwise
  // be taken from the new entry's RAM and shown as done.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      diag_entry_r <= '0;
      diag_word_r  <= '0;
      diag_busy_r  <= 1'b0;
      diag_done_r  <= 1'b0;
      diag_err_r   <= 1'b0;
      diag_pipe_r  <= '0;
    end else begin
      diag_pipe_r <= {diag_pipe_r[EDAC_RD_LAT-2:0], diag_issue};
      if (diag_issue) begin
        diag_busy_r <= 1'b0;
      end
      if (diag_pipe_r[EDAC_RD_LAT-1]) begin
        diag_done_r <= 1'b1;
        diag_err_r  <= rerr_view[diag_entry_r];
      end
      if (host_diag_write && diag_sel_ok) begin
        diag_entry_r <= ENTRY_W'(host_entry);
        diag_word_r  <= ENTRY_AW'(host_word);
        diag_busy_r  <= 1'b1;
        diag_done_r  <= 1'b0;
        diag_err_r   <= 1'b0;
        diag_pipe_r  <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (diag_pipe_r[EDAC_RD_LAT-1]) begin
      diag_data_r <= rdata_view[diag_entry_r];
    end
  end

  assign o_diag_hit  = diag_hit;
  assign o_diag_word = diag_word_r;

  logic [DIAG_CODES-1:0][AXIL_DATA_W-1:0] diag_view;

  assign diag_view = (DIAG_CODES * AXIL_DATA_W)'(diag_data_r);

  // ==========================================================================
  // Host window
  // ==========================================================================
  logic      [15:0] host_addr;
  logic      [ 3:0] host_index;
  logic      [ 2:0] host_piece;
  logic      [ 3:0] count_entry;
  logic      [ 2:0] count_seg;
  host_rsp_t        host_rsp_nxt;

  always_comb begin
    host_addr    = i_host_req.addr;
    host_index   = host_addr[5:2];
    host_piece   = host_addr[4:2] - 3'd2;
    count_entry  = host_addr[8:5];
    count_seg    = host_addr[4:2];
    host_rsp_nxt = '0;
    host_rsp_nxt.ack = i_host_req.req;
    if (i_host_req.req) begin
      if (i_host_req.we) begin
        host_rsp_nxt.err = !(host_addr == ADDR_DIAG_SEL && diag_sel_ok);
      end else if (host_addr[1:0] != 2'b00) begin
        host_rsp_nxt.err = 1'b1;
      end else if (host_addr[15:6] == ADDR_TABLE[15:6]) begin
        if (int'(host_index) < ENTRIES) begin
          host_rsp_nxt.rdata[31:30] = entry_view[host_index].state;
          host_rsp_nxt.rdata[29:26] = entry_view[host_index].epoch;
          host_rsp_nxt.rdata[15:0]  = entry_view[host_index].block;
        end else begin
          host_rsp_nxt.err = 1'b1;
        end
      end else if (host_addr[15:6] == ADDR_COUNT[15:6]) begin
        if (int'(host_index) < ENTRIES) begin
          host_rsp_nxt.rdata = 32'(entry_view[host_index].count);
        end else begin
          host_rsp_nxt.err = 1'b1;
        end
      end else if (host_addr[15:6] == ADDR_DEAD[15:6]) begin
        if (int'(host_index) < ENTRIES) begin
          host_rsp_nxt.rdata = 32'(dead_view[host_index]);
        end else begin
          host_rsp_nxt.err = 1'b1;
        end
      end else if (host_addr[15:9] == ADDR_SEG_COUNT[15:9]) begin
        if (int'(count_entry) < ENTRIES && int'(count_seg) < SEGMENTS) begin
          host_rsp_nxt.rdata = 32'(count_view[count_entry][count_seg]);
        end else begin
          host_rsp_nxt.err = 1'b1;
        end
      end else if (host_addr == ADDR_DIAG_SEL) begin
        host_rsp_nxt.rdata[3:0] = 4'(diag_entry_r);
        host_rsp_nxt.rdata[SEL_WORD_LSB+:SEL_WORD_W] = SEL_WORD_W'(diag_word_r);
      end else if (host_addr == ADDR_DIAG_STATUS) begin
        host_rsp_nxt.rdata[0] = diag_done_r;
        host_rsp_nxt.rdata[1] = diag_err_r;
      end else if (host_addr >= ADDR_DIAG_DATA
                   && host_addr < ADDR_DIAG_DATA + 16'(4 * DIAG_PIECES)) begin
        host_rsp_nxt.rdata = diag_view[host_piece];
      end else begin
        host_rsp_nxt.err = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_host_rsp <= '0;
    end else begin
      o_host_rsp <= host_rsp_nxt;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (ENTRY_WORDS > (1 << SEL_WORD_W)) begin : g_word_field_small
    $error("DIAG_SEL word field of %0d bits for %0d words", SEL_WORD_W, ENTRY_WORDS);
  end

`ifndef SYNTHESIS
  a_host_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_host_req.req |=> o_host_rsp.ack);

  a_refused_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && host_diag_write && !diag_sel_ok
    |=> $stable(
      diag_entry_r
  ) && $stable(
      diag_word_r
  ) && o_host_rsp.err);

  a_diag_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(diag_word_r) < ENTRY_WORDS);
`endif

endmodule
