// ============================================================================
// ino_stat_ring_host.sv : ring diagnostic read and host window
// ============================================================================

module ino_stat_ring_host
  import ino_pkg::*;
#(
    parameter  int DET_BANDS     = 64,
    parameter  int WINDOW_BLOCKS = 8,
    localparam int RING_WORDS    = ring_words(DET_BANDS),
    localparam int RING_AW       = $clog2(RING_WORDS),
    localparam int ENTRIES       = WINDOW_BLOCKS + 2
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  host_req_t                                  i_host_req,
    output host_rsp_t                                  o_host_rsp,
    input  ring_entry_t [ENTRIES-1:0]                  i_entry,
    // entry RAM access, taken when no owner uses the entry
    input  logic        [ENTRIES-1:0]                  i_owner_busy,
    output logic        [ENTRIES-1:0]                  o_diag_hit,
    output logic        [RING_AW-1:0]                  o_diag_word,
    input  logic        [ENTRIES-1:0][RING_WORD_W-1:0] i_ram_rdata,
    input  logic        [ENTRIES-1:0]                  i_ram_rerr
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

  logic        [ENTRY_CODES-1:0][RING_WORD_W-1:0] rdata_view;
  logic        [ENTRY_CODES-1:0]                  rerr_view;
  ring_entry_t [ HOST_CODES-1:0]                  entry_view;

  assign rdata_view = (ENTRY_CODES * RING_WORD_W)'(i_ram_rdata);
  assign rerr_view  = ENTRY_CODES'(i_ram_rerr);
  assign entry_view = (HOST_CODES * $bits(ring_entry_t))'(i_entry);

  // ==========================================================================
  // Diagnostic read
  // ==========================================================================
  logic [    ENTRY_W-1:0] diag_entry_r;
  logic [    RING_AW-1:0] diag_word_r;
  logic                   diag_busy_r;
  logic                   diag_done_r;
  logic                   diag_err_r;
  logic [EDAC_RD_LAT-1:0] diag_pipe_r;
  logic [RING_WORD_W-1:0] diag_data_r;
  logic [    ENTRIES-1:0] diag_hit;
  logic                   diag_issue;
  logic                   diag_sel_ok;
  logic [            3:0] host_entry;
  logic [            9:0] host_word;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      diag_hit[e] = diag_busy_r && diag_entry_r == ENTRY_W'(e) && !i_owner_busy[e];
    end
    diag_issue  = |diag_hit;
    host_entry  = i_host_req.wdata[3:0];
    host_word   = i_host_req.wdata[25:16];
    diag_sel_ok = int'(host_entry) < ENTRIES && int'(host_word) < RING_WORDS;
  end

  logic host_diag_write;
  assign host_diag_write = i_host_req.req && i_host_req.we && i_host_req.addr == ADDR_DIAG_SEL;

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
        diag_word_r  <= RING_AW'(host_word);
        diag_busy_r  <= 1'b1;
        diag_done_r  <= 1'b0;
        diag_err_r   <= 1'b0;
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
  host_rsp_t        host_rsp_nxt;

  always_comb begin
    host_addr    = i_host_req.addr;
    host_index   = host_addr[5:2];
    host_piece   = host_addr[4:2] - 3'd2;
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
      end else if (host_addr == ADDR_DIAG_SEL) begin
        host_rsp_nxt.rdata[3:0]   = 4'(diag_entry_r);
        host_rsp_nxt.rdata[25:16] = 10'(diag_word_r);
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
`ifndef SYNTHESIS
  a_host_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_host_req.req |=> o_host_rsp.ack);
`endif

endmodule
