// ============================================================================
// ino_transposer.sv : double-buffered line buffer and vector feed
// ============================================================================

module ino_transposer
  import ino_pkg::*;
#(
  parameter int PIXELS     = 1024,
  parameter int DET_BANDS  = 64,
  parameter int LANES      = 4,
  // Derived, not for override
  parameter int BANK_WORDS = DET_BANDS * PIXELS / 4,
  parameter int ADDR_W     = $clog2(BANK_WORDS)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Ingest writes
  input logic              i_tp_wr,
  input logic              i_tp_wr_bank,
  input logic [ADDR_W-1:0] i_tp_wr_addr,
  input logic [  TP_W-1:0] i_tp_wr_data,
  input logic              i_line_acc,
  input logic              i_line_bank,

  // Schedule
  input sched_t i_sched,

  // Coefficient bank, mu
  output logic            o_mu_rd,
  output logic [     5:0] o_mu_addr,
  input  logic [MU_W-1:0] i_mu_rdata,
  input  logic            i_mu_ok,

  // Vector feed
  output logic                             o_feed_valid,
  output logic        [      5:0]          o_feed_band,
  output logic                             o_feed_first,
  output logic                             o_feed_last,
  output logic        [LANES-1:0][X_W-1:0] o_feed_x,
  output logic        [ MU_W-1:0]          o_feed_mu,
  output logic                             o_feed_mu_ok,
  output pix_status_t [LANES-1:0]          o_feed_stat,
  output logic        [LANES-1:0]          o_feed_pix,

  // EDAC events, bank 0 and bank 1
  output edac_evt_t [1:0] o_evt
);

  // ==========================================================================
  // Build constants
  // ==========================================================================
  localparam int WPB = words_per_band(LANES);
  localparam int SLOTS = slots_per_line(PIXELS, LANES);
  localparam int BAND_WORDS = PIXELS / 4;
  localparam int BAND_W = 6;
  localparam int WORD_W = 2;
  localparam int PIXEL_W = $clog2(PIXELS + MAX_LANES) + 1;
  localparam int BASE_W = PIXEL_W - 2;
  // The capture stage holds a complete band WPB + 2 cycles after its first
  // read. The stages after it bring the band to FEED_OUT_LAT.
  localparam int OUT_STAGES = FEED_OUT_LAT - WPB - 2;
  localparam int MU_STAGES = FEED_OUT_LAT - EDAC_RD_LAT;
  localparam int TAG_STAGES = FEED_OUT_LAT;
  localparam int SC = slot_cycles(DET_BANDS, LANES);
  // line_start follows line_acc by INGEST_LAT - ACC_LAT cycles
  localparam int START_WAIT = INGEST_LAT - ACC_LAT - 2;
  localparam int WAIT_W = 3;

  // ==========================================================================
  // Early schedule
  // ==========================================================================
  // The read sequencer runs one cycle ahead of the schedule, so the bank
  // request, write enable and address leave flops in the access cycle.
  logic              start_pending_r;
  logic [WAIT_W-1:0] start_wait_r;
  logic              start_next;
  logic              slot_next;
  logic              slot_go;
  logic              slot_go_late_r;

  assign start_next = start_pending_r && (start_wait_r == '0);
  assign slot_next  = i_sched.run && (i_sched.cyc == CYC_W'(SC - 1))
                      && (i_sched.slot < SLOT_W'(SLOTS - 1));
  assign slot_go    = start_next || slot_next;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_pending_r <= 1'b0;
      start_wait_r    <= '0;
      slot_go_late_r  <= 1'b0;
    end else begin
      if (i_line_acc) begin
        start_pending_r <= 1'b1;
        start_wait_r    <= WAIT_W'(START_WAIT);
      end else if (start_next) begin
        start_pending_r <= 1'b0;
      end else if (start_pending_r) begin
        start_wait_r <= start_wait_r - 1'b1;
      end
      slot_go_late_r <= slot_go;
    end
  end

  // ==========================================================================
  // Bank select
  // ==========================================================================
  // The bank is taken at line_acc and used from line_start, because ingest
  // may change its line_bank before the schedule begins.
  logic pend_bank_r;
  logic read_bank_r;
  logic read_bank;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_bank_r <= 1'b0;
      read_bank_r <= 1'b0;
    end else begin
      if (i_line_acc) begin
        pend_bank_r <= i_line_bank;
      end
      if (start_next) begin
        read_bank_r <= pend_bank_r;
      end
    end
  end

  assign read_bank = start_next ? pend_bank_r : read_bank_r;

  // ==========================================================================
  // Slot position
  // ==========================================================================
  logic [PIXEL_W-1:0] slot_pixel;
  logic [ BASE_W-1:0] slot_base;
  logic [PIXEL_W-1:0] next_pixel_r;
  logic [        1:0] slot_offset_r;
  logic [   WORD_W:0] slot_words_r;
  logic [  LANES-1:0] slot_pix_r;
  logic [   WORD_W:0] slot_words;
  logic [   BASE_W:0] words_left;

  assign slot_pixel = start_next ? '0 : next_pixel_r;
  assign slot_base = slot_pixel[PIXEL_W-1:2];
  assign words_left = (BASE_W + 1)'(BAND_WORDS) - slot_base;
  assign slot_words = (words_left < (BASE_W + 1)'(WPB)) ? words_left[WORD_W:0] : (WORD_W + 1)'(WPB);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_pixel_r  <= '0;
      slot_offset_r <= '0;
      slot_words_r  <= '0;
      slot_pix_r    <= '0;
    end else if (slot_go) begin
      next_pixel_r  <= slot_pixel + PIXEL_W'(LANES);
      slot_offset_r <= slot_pixel[1:0];
      slot_words_r  <= slot_words;
      for (int k = 0; k < LANES; k++) begin
        slot_pix_r[k] <= (slot_pixel + PIXEL_W'(k)) < PIXEL_W'(PIXELS);
      end
    end
  end

  // Capture and output use the slot from its first schedule cycle
  logic [      1:0] lane_offset_r;
  logic [LANES-1:0] lane_pix_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_offset_r <= '0;
      lane_pix_r    <= '0;
    end else if (slot_go_late_r) begin
      lane_offset_r <= slot_offset_r;
      lane_pix_r    <= slot_pix_r;
    end
  end

  // ==========================================================================
  // Read sequencer
  // ==========================================================================
  logic              read_active_r;
  logic [BAND_W-1:0] read_band_r;
  logic [WORD_W-1:0] read_word_r;
  logic [ADDR_W-1:0] read_addr_r;
  logic [ADDR_W-1:0] band_addr_r;

  logic              cur_active;
  logic [BAND_W-1:0] cur_band;
  logic [WORD_W-1:0] cur_word;
  logic [ADDR_W-1:0] cur_addr;
  logic [ADDR_W-1:0] cur_band_addr;
  logic              cur_exists;
  logic              cur_last_word;
  logic              cur_last_band;
  logic              read_req;
  logic              band_read;

  assign cur_active    = slot_go || read_active_r;
  assign cur_band      = slot_go ? '0 : read_band_r;
  assign cur_word      = slot_go ? '0 : read_word_r;
  assign cur_band_addr = slot_go ? ADDR_W'(slot_base) : band_addr_r;
  assign cur_addr      = slot_go ? ADDR_W'(slot_base) : read_addr_r;
  assign cur_exists    = slot_go || ({1'b0, read_word_r} < slot_words_r);
  assign cur_last_word = (cur_word == WORD_W'(WPB - 1));
  assign cur_last_band = (cur_band == BAND_W'(DET_BANDS - 1));
  assign read_req      = cur_active && cur_exists;
  assign band_read     = cur_active && (cur_word == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_active_r <= 1'b0;
      read_band_r   <= '0;
      read_word_r   <= '0;
      read_addr_r   <= '0;
      band_addr_r   <= '0;
    end else if (cur_active) begin
      read_active_r <= !(cur_last_word && cur_last_band);
      if (cur_last_word) begin
        read_band_r <= cur_band + 1'b1;
        read_word_r <= '0;
        read_addr_r <= cur_band_addr + ADDR_W'(BAND_WORDS);
        band_addr_r <= cur_band_addr + ADDR_W'(BAND_WORDS);
      end else begin
        read_band_r <= cur_band;
        read_word_r <= cur_word + 1'b1;
        read_addr_r <= cur_addr + 1'b1;
        band_addr_r <= cur_band_addr;
      end
    end
  end

  // ==========================================================================
  // Line buffer banks
  // ==========================================================================
  logic      [       1:0] bank_wr;
  logic      [       1:0] bank_rd;
  logic      [       1:0] bank_req;
  logic      [ADDR_W-1:0] bank_addr         [2];
  logic      [  TP_W-1:0] bank_rdata        [2];
  logic      [       1:0] bank_rerr;
  logic                   bank_rvalid_unused[2];
  logic                   bank_sweep_unused [2];
  edac_evt_t [       0:0] bank_evt          [2];

  logic      [       1:0] bank_we;
  logic      [  TP_W-1:0] bank_wdata_r;

  // Ingest writes land one cycle after they are presented. The bank
  // requests, write enables and addresses are triplicated, because an upset
  // would write a valid word over another pixel's word.
  typedef struct packed {
    logic [1:0]             req;
    logic [1:0]             we;
    logic [1:0][ADDR_W-1:0] addr;
  } bank_port_t;

  bank_port_t port_nxt;
  bank_port_t port_r;

  always_comb begin
    for (int j = 0; j < 2; j++) begin
      port_nxt.req[j]  = bank_wr[j] || bank_rd[j];
      port_nxt.we[j]   = bank_wr[j];
      port_nxt.addr[j] = bank_wr[j] ? i_tp_wr_addr : cur_addr;
    end
  end

  ino_tmr_reg #(
    .WIDTH      ($bits(bank_port_t)),
    .RESET_VALUE('0)
  ) u_port_reg (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_en   (1'b1),
    .i_d    (port_nxt),
    .o_q    (port_r)
  );

  always_comb begin
    for (int j = 0; j < 2; j++) begin
      bank_req[j]  = port_r.req[j];
      bank_we[j]   = port_r.we[j];
      bank_addr[j] = port_r.addr[j];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tp_wr) begin
      bank_wdata_r <= i_tp_wr_data;
    end
  end

  always_comb begin
    for (int j = 0; j < 2; j++) begin
      bank_wr[j] = i_tp_wr && (i_tp_wr_bank == 1'(j));
      bank_rd[j] = read_req && (read_bank == 1'(j));
    end
  end

  ino_edac_ram #(
    .WORDS     (BANK_WORDS),
    .DATA_W    (TP_W),
    .MEM       (MEM_TRANSP),
    .INST      (0),
    .WRITE_BACK(1),
    .SWEEP     (0)
  ) u_bank0 (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_req      (bank_req[0]),
    .i_we       (bank_we[0]),
    .i_addr     (bank_addr[0]),
    .i_wdata    (bank_wdata_r),
    .i_free     (!bank_req[0]),
    .i_sweep_en (1'b1),
    .i_sweep_last (addr_bits(BANK_WORDS)'(BANK_WORDS - 1)),
    .o_rvalid   (bank_rvalid_unused[0]),
    .o_rdata    (bank_rdata[0]),
    .o_rerr     (bank_rerr[0]),
    .o_evt      (bank_evt[0]),
    .o_sweep_dbl(bank_sweep_unused[0])
  );

  ino_edac_ram #(
    .WORDS     (BANK_WORDS),
    .DATA_W    (TP_W),
    .MEM       (MEM_TRANSP),
    .INST      (1),
    .WRITE_BACK(1),
    .SWEEP     (0)
  ) u_bank1 (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_req      (bank_req[1]),
    .i_we       (bank_we[1]),
    .i_addr     (bank_addr[1]),
    .i_wdata    (bank_wdata_r),
    .i_free     (!bank_req[1]),
    .i_sweep_en (1'b1),
    .i_sweep_last (addr_bits(BANK_WORDS)'(BANK_WORDS - 1)),
    .o_rvalid   (bank_rvalid_unused[1]),
    .o_rdata    (bank_rdata[1]),
    .o_rerr     (bank_rerr[1]),
    .o_evt      (bank_evt[1]),
    .o_sweep_dbl(bank_sweep_unused[1])
  );

  assign o_evt[0] = bank_evt[0][0];
  assign o_evt[1] = bank_evt[1][0];

  // ==========================================================================
  // Read tags to the data return
  // ==========================================================================
  typedef struct packed {
    logic              valid;
    logic              bank;
    logic [WORD_W-1:0] word;
  } read_tag_t;

  typedef struct packed {
    logic              valid;
    logic [BAND_W-1:0] band;
  } band_tag_t;

  // Stage 0 of each tag is the request cycle
  read_tag_t read_tag_r[EDAC_RD_LAT+1];
  band_tag_t band_tag_r[ TAG_STAGES+1];

  // Mean read
  assign o_mu_rd   = band_tag_r[0].valid;
  assign o_mu_addr = band_tag_r[0].band;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s <= EDAC_RD_LAT; s++) begin
        read_tag_r[s] <= '0;
      end
      for (int s = 0; s <= TAG_STAGES; s++) begin
        band_tag_r[s] <= '0;
      end
    end else begin
      read_tag_r[0].valid <= read_req;
      read_tag_r[0].bank  <= read_bank;
      read_tag_r[0].word  <= cur_word;
      band_tag_r[0].valid <= band_read;
      band_tag_r[0].band  <= cur_band;
      for (int s = 1; s <= EDAC_RD_LAT; s++) begin
        read_tag_r[s] <= read_tag_r[s-1];
      end
      for (int s = 1; s <= TAG_STAGES; s++) begin
        band_tag_r[s] <= band_tag_r[s-1];
      end
    end
  end

  // ==========================================================================
  // Lane capture
  // ==========================================================================
  read_tag_t            data_tag;
  logic      [TP_W-1:0] data_word;
  logic                 data_uncorr;

  assign data_tag    = read_tag_r[EDAC_RD_LAT];
  assign data_word   = bank_rdata[data_tag.bank];
  assign data_uncorr = bank_rerr[data_tag.bank];

  logic        [       3:0] lane_place[LANES];
  logic        [WORD_W-1:0] lane_word [LANES];
  logic        [       1:0] lane_pos  [LANES];
  logic        [   X_W-1:0] cap_x_r   [LANES];
  pix_status_t              cap_stat_r[LANES];

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      lane_place[k] = 4'(lane_offset_r) + 4'(k);
      lane_word[k]  = lane_place[k][3:2];
      lane_pos[k]   = lane_place[k][1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      if (data_tag.valid && (data_tag.word == lane_word[k])) begin
        cap_x_r[k]           <= data_word[X_W*lane_pos[k]+:X_W];
        cap_stat_r[k].masked <= data_word[TP_MASK_LSB+int'(lane_pos[k])];
        cap_stat_r[k].uncorr <= data_word[TP_UNC_LSB+int'(lane_pos[k])] || data_uncorr;
        cap_stat_r[k].sat    <= data_word[TP_SAT_LSB+int'(lane_pos[k])];
      end
    end
  end

  // ==========================================================================
  // Output alignment
  // ==========================================================================
  logic        [LANES-1:0][X_W-1:0] x_pipe_r   [OUT_STAGES];
  logic        [LANES-1:0][X_W-1:0] x_entry;
  pix_status_t [LANES-1:0]          stat_entry;
  pix_status_t [LANES-1:0]          stat_last;
  band_tag_t                        last_tag;
  logic                             last_first;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      x_entry[k]    = lane_pix_r[k] ? cap_x_r[k] : '0;
      stat_entry[k] = lane_pix_r[k] ? cap_stat_r[k] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    x_pipe_r[0] <= x_entry;
    for (int s = 1; s < OUT_STAGES; s++) begin
      x_pipe_r[s] <= x_pipe_r[s-1];
    end
  end

  // Status runs one stage short of x, the accumulator being the last stage
  if (OUT_STAGES > 1) begin : g_stat_delay
    pix_status_t [LANES-1:0] stat_pipe_r[OUT_STAGES-1];

    always_ff @(posedge i_clk) begin
      stat_pipe_r[0] <= stat_entry;
      for (int s = 1; s < OUT_STAGES - 1; s++) begin
        stat_pipe_r[s] <= stat_pipe_r[s-1];
      end
    end

    assign stat_last = stat_pipe_r[OUT_STAGES-2];
  end else begin : g_stat_direct
    assign stat_last = stat_entry;
  end

  // The band tag one cycle before the output
  assign last_tag   = band_tag_r[TAG_STAGES-1];
  assign last_first = (last_tag.band == '0);

  // Status accumulates over the bands of the slot
  pix_status_t [LANES-1:0] stat_acc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_acc_r <= '0;
    end else if (last_tag.valid) begin
      for (int k = 0; k < LANES; k++) begin
        stat_acc_r[k] <= last_first ? stat_last[k] : (stat_acc_r[k] | stat_last[k]);
      end
    end
  end

  // ==========================================================================
  // Mean alignment
  // ==========================================================================
  logic [MU_W-1:0] mu_pipe_r   [MU_STAGES];
  logic            mu_ok_pipe_r[MU_STAGES];

  always_ff @(posedge i_clk) begin
    mu_pipe_r[0]    <= i_mu_rdata;
    mu_ok_pipe_r[0] <= i_mu_ok;
    for (int s = 1; s < MU_STAGES; s++) begin
      mu_pipe_r[s]    <= mu_pipe_r[s-1];
      mu_ok_pipe_r[s] <= mu_ok_pipe_r[s-1];
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  band_tag_t out_tag;

  assign out_tag      = band_tag_r[TAG_STAGES];
  assign o_feed_valid = out_tag.valid;
  assign o_feed_band  = out_tag.band;
  assign o_feed_first = out_tag.valid && (out_tag.band == '0);
  assign o_feed_last  = out_tag.valid && (out_tag.band == BAND_W'(DET_BANDS - 1));
  assign o_feed_x     = x_pipe_r[OUT_STAGES-1];
  assign o_feed_stat  = stat_acc_r;
  assign o_feed_pix   = lane_pix_r;
  assign o_feed_mu    = mu_pipe_r[MU_STAGES-1];
  assign o_feed_mu_ok = mu_ok_pipe_r[MU_STAGES-1];

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (PIXELS % 4 == 0 && PIXELS >= 16 && PIXELS <= MAX_PIXELS);
    assert (DET_BANDS % 4 == 0 && DET_BANDS <= MAX_DET_BANDS);
    assert (LANES >= 1 && LANES <= MAX_LANES);
    assert (WPB >= 1 && WPB <= 3);
    assert (slot_cycles(DET_BANDS, LANES) >= DET_BANDS * WPB + FEED_OUT_LAT);
  end

  // Ingest and feed never share a bank
  a_bank_conflict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(bank_wr[0] && bank_rd[0]) && !(bank_wr[1] && bank_rd[1]));

  // The early schedule leads the broadcast one by exactly one cycle
  a_start_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n |=> $past(start_next) == i_sched.line_start);

  a_slot_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_go_late_r == (i_sched.run && i_sched.slot_start && (i_sched.slot < SLOT_W'(SLOTS))));

  // A slot starts only after the previous slot's reads
  a_slot_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_go |-> !read_active_r);

  a_read_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_req |-> (int'(cur_addr) < BANK_WORDS));

  a_feed_band :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_feed_valid |-> (int'(o_feed_band) < DET_BANDS));
`endif

endmodule
