// ============================================================================
// ino_ingest.sv : sensor stream framing, tables and binning
// ============================================================================

module ino_ingest
  import ino_pkg::*;
  import ino_ingest_pkg::*;
#(
    parameter  int PIXELS    = 1024,
    parameter  int IN_BANDS  = 256,
    parameter  int DET_BANDS = 64,
    localparam int TP_AW     = $clog2(DET_BANDS * PIXELS / 4),
    localparam int N_EVT     = ingest_evt_count(PIXELS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Sensor stream
    input  logic [BEAT_W-1:0] i_s_axis_tdata,
    input  logic              i_s_axis_tvalid,
    output logic              o_s_axis_tready,
    input  logic              i_s_axis_tlast,
    input  logic              i_s_axis_tuser,
    input  logic [TIME_W-1:0] i_time_tag,

    // Configuration and commands
    input logic                i_enable,
    input logic [SAMPLE_W-1:0] i_sat_level,
    input logic [     D_W-1:0] i_flag_thr,
    input logic [     D_W-1:0] i_excl_thr,
    input logic                i_stats_restart,
    input logic                i_segmented,
    input logic                i_bandmap_commit,
    input logic                i_mask_commit,

    // Table windows
    input  host_req_t i_bandmap_host,
    output host_rsp_t o_bandmap_rsp,
    input  host_req_t i_mask_host,
    output host_rsp_t o_mask_rsp,

    // Status
    output logic o_ready,
    output logic o_bandmap_busy,
    output logic o_mask_busy,
    output logic o_bandmap_refused,
    output logic o_bandmap_refuse,
    output logic o_table_err,

    // Sequencer
    input logic i_gap_ok,

    // Transposer write port
    output logic             o_tp_wr,
    output logic             o_tp_wr_bank,
    output logic [TP_AW-1:0] o_tp_wr_addr,
    output logic [ TP_W-1:0] o_tp_wr_data,

    // Line results
    output logic      o_line_acc,
    output logic      o_line_bank,
    output line_ctx_t o_line_ctx,
    output logic      o_drop_short,
    output logic      o_drop_long,
    output logic      o_drop_overrun,
    output logic      o_drop_table,

    output edac_evt_t [N_EVT-1:0] o_evt
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int BW = band_words(PIXELS);
  localparam int NR = row_rams(PIXELS);
  localparam int NRB = row_rams_per_bank(PIXELS);
  localparam int HALF = BW / 2;
  localparam int SEL_W = row_sel_w(PIXELS);
  localparam int ADDR_W = row_addr_w(PIXELS);
  localparam int MW = mask_words(PIXELS);
  localparam int WORD_W = ($clog2(BW) > 3) ? $clog2(BW) : 3;
  localparam int BAND_W = 8;
  localparam int END_W = 10;
  localparam int BIN_W = $clog2(DET_BANDS) + 1;
  localparam int BM_AW = $clog2(DET_BANDS);
  localparam int MASK_AW = (MW > 1) ? $clog2(MW) : 1;
  localparam int MASK_W = 32;

  // ==========================================================================
  // Declarations
  // ==========================================================================
  typedef struct packed {
    logic in_force;     // mode of the last accepted line
    logic line_seg;     // CTRL.SEGMENTED at the last first beat
    logic line_change;  // the last first beat saw a new mode
  } mode_t;

  typedef struct packed {
    logic              live;      // beat of an enabled line
    logic              first;     // first beat of a line
    logic              complete;  // last beat, right count and tlast
    logic              gap_ok;
    logic              id;
    logic [BAND_W-1:0] band;
    logic [WORD_W-1:0] word;
    logic [BEAT_W-1:0] samples;
  } beat_t;

  typedef struct packed {
    logic              live;
    logic              id;
    logic [BAND_W-1:0] band;
    logic [WORD_W-1:0] word;
    logic [BEAT_W-1:0] samples;
    logic [3:0]        sat;
    logic              tp_bank;
  } lane_t;

  // Framing
  logic                          ready_r;
  logic                          beat_acc;
  logic                          in_line_r;
  logic                          live_r;
  logic                          line_id_r;
  logic           [  BAND_W-1:0] band_r;
  logic           [  WORD_W-1:0] word_r;
  logic                          pos_in_line;
  logic           [  BAND_W-1:0] pos_band;
  logic           [  WORD_W-1:0] pos_word;
  logic                          pos_live;
  logic                          pos_end;
  logic                          cut_short;
  logic                          end_short;
  logic                          end_long;
  logic                          end_ok;
  logic           [         1:0] short_count;
  logic           [         1:0] short_pend_r;
  logic                          long_r;

  // Line context
  logic           [  TIME_W-1:0] ctx_time_r;
  logic           [     D_W-1:0] ctx_flag_r;
  logic           [     D_W-1:0] ctx_excl_r;
  logic           [SAMPLE_W-1:0] sat_level_r;
  logic                          restart_pend_r;
  logic                          restart_since_r;
  logic                          line_restart_r;
  mode_t                         mode_r;
  mode_t                         mode_nxt;

  // Beat pipeline
  beat_t                         beat_s0;
  beat_t                         beat_s1_r;
  logic                          any_first_s0;
  logic                          any_first_s1_r;
  lane_t                         lane_s1;
  lane_t                         lane_s2_r;
  lane_t                         lane_s3_r;
  lane_t                         lane_s4_r;

  // Accept
  logic                          tp_bank_r;
  logic                          line_err_r;
  logic                          line_err_id_r;
  logic                          line_err_set;
  logic                          accept;
  logic                          drop_tbl;
  logic                          drop_ovr;
  logic                          line_acc_r;
  logic                          line_bank_r;
  line_ctx_t                     line_ctx_r;
  logic                          drop_table_r;
  logic                          drop_overrun_r;

  // Band map reads and cursor
  logic                          bm_rd;
  logic           [   BM_AW-1:0] bm_rd_addr;
  logic                          bm_rd_valid;
  bandmap_entry_t                bm_rd_data;
  logic                          bm_rd_err;
  logic                          bm_swap;
  logic                          bm_ready;
  logic                          bm_err;
  logic                          bm_start_rd;
  logic                          bm_second_rd;
  logic                          bm_next_rd;
  logic                          second_s2_r;
  logic           [         1:0] bm_tag_cur_r;
  logic           [         1:0] bm_tag_id_r;
  edac_evt_t      [         1:0] bm_evt;

  logic           [  BAND_W-1:0] cur_first_r;
  logic           [   END_W-1:0] cur_last_r;
  logic                          cur_valid_r;
  logic           [   BIN_W-1:0] cur_bin_r;
  logic           [   TP_AW-1:0] tp_base_r;
  logic           [  BAND_W-1:0] next_first_r;
  logic           [   END_W-1:0] next_last_r;
  logic                          next_valid_r;
  logic           [   BIN_W-1:0] fetch_bin;
  logic                          in_bin;
  logic                          bin_first;
  logic                          bin_last;
  logic                          advance;
  logic                          word_end_s4;

  // Mask reads and cache
  logic                          mk_rd;
  logic           [ MASK_AW-1:0] mk_rd_addr;
  logic                          mk_rd_valid;
  logic           [  MASK_W-1:0] mk_rd_data;
  logic                          mk_rd_err;
  logic                          mk_ready;
  logic                          mk_err;
  logic                          mk_swap;
  logic                          mk_ahead_rd;
  logic           [  WORD_W-1:0] word_m_s1;
  logic                          mk_ahead_s0;
  logic           [  WORD_W-1:0] word_m_s0;
  logic                          mk_rd_nxt;
  logic           [ MASK_AW-1:0] mk_rd_addr_nxt;
  logic                          mk_rd_r;
  logic           [ MASK_AW-1:0] mk_rd_addr_r;
  logic           [         1:0] mk_tag_w0_r;
  logic           [         1:0] mk_tag_slot_r;
  logic           [         1:0] mk_tag_id_r;
  logic           [  MASK_W-1:0] mask_w0_r;
  logic           [  MASK_W-1:0] mask_slot_r     [2];
  logic           [  WORD_W-1:0] word_m_s4;
  logic           [  MASK_W-1:0] mask_word_s4;
  logic           [         3:0] mask_s4;
  edac_evt_t      [         1:0] mk_evt;

  // Row accumulator
  logic           [   SEL_W-1:0] row_sel_s4;
  logic           [  ADDR_W-1:0] row_addr_s4;
  logic           [   TP_AW-1:0] tp_addr_s4;
  edac_evt_t      [      NR-1:0] row_evt;

  // ==========================================================================
  // Stream handshake
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= bm_ready && mk_ready;
    end
  end

  assign o_s_axis_tready = ready_r;
  assign o_ready         = ready_r;
  assign beat_acc        = i_s_axis_tvalid && ready_r;

  // ==========================================================================
  // Framing
  // ==========================================================================
  // A first beat always opens a line, cutting short any line in progress.
  // Beats between a dropped line and the next first beat are discarded.
  assign pos_in_line     = i_s_axis_tuser || in_line_r;
  assign pos_band        = i_s_axis_tuser ? '0 : band_r;
  assign pos_word        = i_s_axis_tuser ? '0 : word_r;
  assign pos_live        = i_s_axis_tuser ? i_enable : live_r;
  assign pos_end         = (pos_band == BAND_W'(IN_BANDS - 1)) && (pos_word == WORD_W'(BW - 1));

  assign cut_short       = beat_acc && i_s_axis_tuser && in_line_r && live_r;
  assign end_short       = beat_acc && pos_in_line && pos_live && i_s_axis_tlast && !pos_end;
  assign end_long        = beat_acc && pos_in_line && pos_live && !i_s_axis_tlast && pos_end;
  assign end_ok          = beat_acc && pos_in_line && i_s_axis_tlast && pos_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_line_r <= 1'b0;
      live_r    <= 1'b0;
      line_id_r <= 1'b0;
      band_r    <= '0;
      word_r    <= '0;
    end else if (beat_acc) begin
      if (i_s_axis_tuser) begin
        live_r    <= i_enable;
        line_id_r <= ~line_id_r;
      end
      in_line_r <= pos_in_line && !i_s_axis_tlast && !pos_end;
      if (pos_word == WORD_W'(BW - 1)) begin
        word_r <= '0;
        band_r <= pos_band + BAND_W'(1);
      end else begin
        word_r <= pos_word + WORD_W'(1);
        band_r <= pos_band;
      end
    end
  end

  // Two short lines can end on one beat (a first beat with tlast that cuts
  // a line), so shorts are queued and pulsed one per cycle.
  assign short_count = {1'b0, cut_short} + {1'b0, end_short};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      short_pend_r <= '0;
      long_r       <= 1'b0;
    end else begin
      short_pend_r <= short_pend_r + short_count - {1'b0, (short_pend_r != '0)};
      long_r       <= end_long;
    end
  end

  assign o_drop_short = (short_pend_r != '0);
  assign o_drop_long  = long_r;

  // ==========================================================================
  // Line context
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (beat_acc && i_s_axis_tuser) begin
      ctx_time_r  <= i_time_tag;
      ctx_flag_r  <= i_flag_thr;
      ctx_excl_r  <= i_excl_thr;
      sat_level_r <= i_sat_level;
    end
  end

  // ==========================================================================
  // Stage 1: saturation, accept and table starts
  // ==========================================================================
  always_comb begin
    beat_s0          = '0;
    beat_s0.live     = beat_acc && pos_in_line && pos_live;
    beat_s0.first    = i_s_axis_tuser;
    beat_s0.complete = end_ok;
    beat_s0.gap_ok   = i_gap_ok;
    beat_s0.id       = i_s_axis_tuser ? ~line_id_r : line_id_r;
    beat_s0.band     = pos_band;
    beat_s0.word     = pos_word;
    beat_s0.samples  = i_s_axis_tdata;
  end

  // Payload registers carry no reset, only the valid bits do
  always_ff @(posedge i_clk) begin
    beat_s1_r <= beat_s0;
    if (!i_rst_n) begin
      beat_s1_r.live <= 1'b0;
    end
  end

  assign any_first_s0 = beat_acc && i_s_axis_tuser;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      any_first_s1_r <= 1'b0;
    end else begin
      any_first_s1_r <= any_first_s0;
    end
  end

  always_comb begin
    lane_s1         = '0;
    lane_s1.live    = beat_s1_r.live;
    lane_s1.id      = beat_s1_r.id;
    lane_s1.band    = beat_s1_r.band;
    lane_s1.word    = beat_s1_r.word;
    lane_s1.samples = beat_s1_r.samples;
    lane_s1.tp_bank = tp_bank_r;
    for (int n = 0; n < 4; n++) begin
      lane_s1.sat[n] = (beat_s1_r.samples[n*SAMPLE_W+:SAMPLE_W] >= sat_level_r)
                    || (beat_s1_r.samples[n*SAMPLE_W+SAMPLE_BITS+:SAMPLE_W-SAMPLE_BITS] != '0);
    end
  end

  // Line table errors
  // Every table read of a line returns before its last beat reaches this
  // stage, so the flag is complete when the line is judged.
  assign line_err_set = (bm_rd_err && (bm_tag_id_r[1] == line_err_id_r))
                     || (mk_rd_err && (mk_tag_id_r[1] == line_err_id_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_err_r    <= 1'b0;
      line_err_id_r <= 1'b0;
    end else if (beat_s1_r.live && beat_s1_r.first) begin
      line_err_r    <= 1'b0;
      line_err_id_r <= beat_s1_r.id;
    end else if (line_err_set) begin
      line_err_r <= 1'b1;
    end
  end

  assign accept   = beat_s1_r.live && beat_s1_r.complete && !line_err_r && beat_s1_r.gap_ok;
  assign drop_tbl = beat_s1_r.live && beat_s1_r.complete && line_err_r;
  assign drop_ovr = beat_s1_r.live && beat_s1_r.complete && !line_err_r && !beat_s1_r.gap_ok;

  // Statistics restart
  // A request stays pending until a line that carried it is accepted. One
  // that arrives after a line's first beat goes to the following line.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_pend_r  <= 1'b0;
      restart_since_r <= 1'b0;
      line_restart_r  <= 1'b0;
    end else if (any_first_s1_r) begin
      restart_pend_r  <= restart_pend_r || bm_swap || i_stats_restart;
      restart_since_r <= 1'b0;
      line_restart_r  <= restart_pend_r || bm_swap || i_stats_restart;
    end else if (accept) begin
      restart_pend_r  <= restart_since_r || i_stats_restart;
      restart_since_r <= i_stats_restart;
    end else if (i_stats_restart) begin
      restart_pend_r  <= 1'b1;
      restart_since_r <= 1'b1;
    end
  end

  // Segment mode
  // CTRL.SEGMENTED is sampled in the cycle that samples a restart command,
  // so a CTRL write has the lead of CMD.STATS_RESTART. The mode in force
  // moves only when a line is accepted, and a line whose first beat sees
  // the mode in force gives no restart.
  always_comb begin
    mode_nxt = mode_r;
    if (any_first_s1_r) begin
      mode_nxt.line_seg    = i_segmented;
      mode_nxt.line_change = i_segmented ^ mode_r.in_force;
    end
    if (accept) begin
      mode_nxt.in_force = mode_r.line_seg;
    end
  end

  ino_tmr_reg #(
      .WIDTH      ($bits(mode_t)),
      .RESET_VALUE('0)
  ) u_mode_tmr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (mode_nxt),
      .o_q    (mode_r)
  );

  // Line results
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tp_bank_r      <= 1'b0;
      line_acc_r     <= 1'b0;
      line_bank_r    <= 1'b0;
      drop_table_r   <= 1'b0;
      drop_overrun_r <= 1'b0;
      line_ctx_r     <= '0;
    end else begin
      line_acc_r     <= accept;
      drop_table_r   <= drop_tbl;
      drop_overrun_r <= drop_ovr;
      if (accept) begin
        tp_bank_r              <= ~tp_bank_r;
        line_bank_r            <= tp_bank_r;
        line_ctx_r.time_tag    <= ctx_time_r;
        line_ctx_r.flag_thr    <= ctx_flag_r;
        line_ctx_r.excl_thr    <= ctx_excl_r;
        line_ctx_r.restart     <= line_restart_r || mode_r.line_change;
        line_ctx_r.segmented   <= mode_r.line_seg;
        line_ctx_r.mode_change <= mode_r.line_change;
      end
    end
  end

  assign o_line_acc     = line_acc_r;
  assign o_line_bank    = line_bank_r;
  assign o_line_ctx     = line_ctx_r;
  assign o_drop_table   = drop_table_r;
  assign o_drop_overrun = drop_overrun_r;

  // ==========================================================================
  // Stages 2 to 4
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    lane_s2_r <= lane_s1;
    lane_s3_r <= lane_s2_r;
    lane_s4_r <= lane_s3_r;
    if (!i_rst_n) begin
      lane_s2_r.live <= 1'b0;
      lane_s3_r.live <= 1'b0;
      lane_s4_r.live <= 1'b0;
    end
  end

  // ==========================================================================
  // Band map
  // ==========================================================================
  // Entries 0 and 1 are fetched at the first beat and reach the cursor before
  // that beat reaches stage 4. Every advance then fetches the entry after the
  // next, so the next run is always ready at least one band ahead.
  assign bm_start_rd = beat_s1_r.live && beat_s1_r.first;
  assign bm_second_rd = second_s2_r;

  assign word_end_s4 = (lane_s4_r.word == WORD_W'(BW - 1));
  assign in_bin      = cur_valid_r
                    && (lane_s4_r.band >= cur_first_r)
                    && (END_W'(lane_s4_r.band) <= cur_last_r);
  assign bin_first = (lane_s4_r.band == cur_first_r);
  assign bin_last = (END_W'(lane_s4_r.band) == cur_last_r);

  // Beats of a line that a new first beat has overtaken no longer move the
  // cursor, so their fetches cannot collide with the new line's.
  assign advance    = lane_s4_r.live && (lane_s4_r.id == line_id_r)
                   && in_bin && bin_last && word_end_s4;
  assign fetch_bin = cur_bin_r + BIN_W'(2);
  assign bm_next_rd = advance && (fetch_bin < BIN_W'(DET_BANDS));

  always_comb begin
    bm_rd      = 1'b0;
    bm_rd_addr = '0;
    if (bm_start_rd) begin
      bm_rd = 1'b1;
    end else if (bm_second_rd) begin
      bm_rd      = 1'b1;
      bm_rd_addr = BM_AW'(1);
    end else if (bm_next_rd) begin
      bm_rd      = 1'b1;
      bm_rd_addr = BM_AW'(fetch_bin);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_s2_r <= 1'b0;
    end else begin
      second_s2_r <= bm_start_rd;
    end
  end

  always_ff @(posedge i_clk) begin
    bm_tag_cur_r <= {bm_tag_cur_r[0], bm_start_rd};
    bm_tag_id_r <= {
      bm_tag_id_r[0], bm_start_rd ? beat_s1_r.id : (bm_second_rd ? lane_s2_r.id : lane_s4_r.id)
    };
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r  <= 1'b0;
      next_valid_r <= 1'b0;
      cur_bin_r    <= '0;
      tp_base_r    <= '0;
      cur_first_r  <= '0;
      cur_last_r   <= '0;
      next_first_r <= '0;
      next_last_r  <= '0;
    end else begin
      if (advance) begin
        cur_first_r  <= next_first_r;
        cur_last_r   <= next_last_r;
        cur_valid_r  <= next_valid_r;
        cur_bin_r    <= cur_bin_r + BIN_W'(1);
        tp_base_r    <= tp_base_r + TP_AW'(BW);
        next_valid_r <= 1'b0;
      end

      if (bm_rd_valid && bm_tag_cur_r[1]) begin
        cur_first_r <= bm_rd_data.first;
        cur_last_r  <= END_W'(bm_rd_data.first) + END_W'(bm_rd_data.width_m1);
        cur_valid_r <= 1'b1;
        cur_bin_r   <= '0;
        tp_base_r   <= '0;
      end else if (bm_rd_valid) begin
        next_first_r <= bm_rd_data.first;
        next_last_r  <= END_W'(bm_rd_data.first) + END_W'(bm_rd_data.width_m1);
        next_valid_r <= 1'b1;
      end
    end
  end

  ino_table_ram #(
      .ENTRIES (DET_BANDS),
      .DATA_W  (BANDMAP_W),
      .MEM     (MEM_BANDMAP),
      .IDENTITY(1'b1),
      .CHECK   (1'b1),
      .IN_BANDS(IN_BANDS)
  ) u_bandmap (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rd            (bm_rd),
      .i_rd_addr       (bm_rd_addr),
      .i_rd_nxt        (1'b0),
      .i_rd_addr_nxt   ('0),
      .o_rd_valid      (bm_rd_valid),
      .o_rd_data       (bm_rd_data),
      .o_rd_err        (bm_rd_err),
      .i_line_start    (any_first_s1_r),
      .i_line_start_nxt(any_first_s0),
      .o_swap          (bm_swap),
      .i_commit        (i_bandmap_commit),
      .i_host          (i_bandmap_host),
      .o_host          (o_bandmap_rsp),
      .o_ready         (bm_ready),
      .o_busy          (o_bandmap_busy),
      .o_refused       (o_bandmap_refused),
      .o_refuse        (o_bandmap_refuse),
      .o_err           (bm_err),
      .o_evt           (bm_evt)
  );

  // ==========================================================================
  // Mask
  // ==========================================================================
  // Word 0 is read at the first beat and kept for the line. Word m+1 is read
  // one beat into word m and lands in the slot of its parity, so each word
  // is read once per band.
  assign word_m_s1 = WORD_W'({3'b000, beat_s1_r.word} >> 3);
  assign mk_ahead_rd = beat_s1_r.live && !beat_s1_r.first
                    && (beat_s1_r.word[2:0] == 3'd1)
                    && ((int'(word_m_s1) + 1) < MW);

  // The same reads are decoded from the beat entering stage 1 and
  // registered. The table takes them a cycle ahead, so its RAM request
  // starts at a flop.
  assign word_m_s0 = WORD_W'({3'b000, beat_s0.word} >> 3);
  assign mk_ahead_s0 = beat_s0.live && !beat_s0.first
                    && (beat_s0.word[2:0] == 3'd1)
                    && ((int'(word_m_s0) + 1) < MW);

  assign mk_rd_nxt = (beat_s0.live && beat_s0.first) || mk_ahead_s0;
  assign mk_rd_addr_nxt = mk_ahead_s0 ? MASK_AW'(word_m_s0) + MASK_AW'(1) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mk_rd_r <= 1'b0;
    end else begin
      mk_rd_r <= mk_rd_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    mk_rd_addr_r <= mk_rd_addr_nxt;
  end

  assign mk_rd      = mk_rd_r;
  assign mk_rd_addr = mk_rd_addr_r;

  always_ff @(posedge i_clk) begin
    mk_tag_w0_r   <= {mk_tag_w0_r[0], bm_start_rd};
    mk_tag_slot_r <= {mk_tag_slot_r[0], ~word_m_s1[0]};
    mk_tag_id_r   <= {mk_tag_id_r[0], beat_s1_r.id};
  end

  always_ff @(posedge i_clk) begin
    if (mk_rd_valid) begin
      if (mk_tag_w0_r[1]) begin
        mask_w0_r <= mk_rd_data;
      end else begin
        mask_slot_r[mk_tag_slot_r[1]] <= mk_rd_data;
      end
    end
  end

  assign word_m_s4    = WORD_W'({3'b000, lane_s4_r.word} >> 3);
  assign mask_word_s4 = (word_m_s4 == '0) ? mask_w0_r : mask_slot_r[word_m_s4[0]];
  assign mask_s4      = mask_word_s4[4*lane_s4_r.word[2:0]+:4];

  ino_table_ram #(
      .ENTRIES (MW),
      .DATA_W  (MASK_W),
      .MEM     (MEM_MASK),
      .IDENTITY(1'b0),
      .CHECK   (1'b0),
      .EARLY_RD(1'b1),
      .IN_BANDS(IN_BANDS)
  ) u_mask (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rd            (mk_rd),
      .i_rd_addr       (mk_rd_addr),
      .i_rd_nxt        (mk_rd_nxt),
      .i_rd_addr_nxt   (mk_rd_addr_nxt),
      .o_rd_valid      (mk_rd_valid),
      .o_rd_data       (mk_rd_data),
      .o_rd_err        (mk_rd_err),
      .i_line_start    (any_first_s1_r),
      .i_line_start_nxt(any_first_s0),
      .o_swap          (mk_swap),
      .i_commit        (i_mask_commit),
      .i_host          (i_mask_host),
      .o_host          (o_mask_rsp),
      .o_ready         (mk_ready),
      .o_busy          (o_mask_busy),
      .o_refused       (),
      .o_refuse        (),
      .o_err           (mk_err),
      .o_evt           (mk_evt)
  );

  assign o_table_err = bm_err || mk_err;

  // ==========================================================================
  // Row accumulator
  // ==========================================================================
  always_comb begin
    if (NRB == 2) begin
      row_sel_s4 = SEL_W'(lane_s4_r.word >= WORD_W'(HALF));
      row_addr_s4 = ADDR_W'((lane_s4_r.word >= WORD_W'(HALF))
                            ? lane_s4_r.word - WORD_W'(HALF) : lane_s4_r.word);
    end else begin
      row_sel_s4  = SEL_W'(lane_s4_r.word);
      row_addr_s4 = '0;
    end
  end

  assign tp_addr_s4 = tp_base_r + TP_AW'(lane_s4_r.word);

  ino_row_accum #(
      .PIXELS(PIXELS),
      .TP_AW (TP_AW)
  ) u_row_accum (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (lane_s4_r.live && in_bin),
      .i_bin_first (bin_first),
      .i_bin_last  (bin_last),
      .i_bank      (lane_s4_r.band[0] ^ cur_first_r[0]),
      .i_ram       (row_sel_s4),
      .i_addr      (row_addr_s4),
      .i_samples   (lane_s4_r.samples),
      .i_sat       (lane_s4_r.sat),
      .i_mask      (mask_s4),
      .i_tp_bank   (lane_s4_r.tp_bank),
      .i_tp_addr   (tp_addr_s4),
      .o_tp_wr     (o_tp_wr),
      .o_tp_wr_bank(o_tp_wr_bank),
      .o_tp_wr_addr(o_tp_wr_addr),
      .o_tp_wr_data(o_tp_wr_data),
      .o_evt       (row_evt)
  );

  // ==========================================================================
  // Events
  // ==========================================================================
  always_comb begin
    for (int r = 0; r < NR; r++) begin
      o_evt[r] = row_evt[r];
    end
    o_evt[NR]   = bm_evt[0];
    o_evt[NR+1] = bm_evt[1];
    o_evt[NR+2] = mk_evt[0];
    o_evt[NR+3] = mk_evt[1];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_tready_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_s_axis_tready |=> o_s_axis_tready)
  else $error("tready dropped after the reset sweep");

  a_bm_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($countones(
      {bm_start_rd, bm_second_rd, bm_next_rd}
  ) <= 1))
  else $error("two band map reads in one cycle");

  a_mk_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(bm_start_rd && mk_ahead_rd))
  else $error("two mask reads in one cycle");

  a_mk_read_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mk_rd == (bm_start_rd || mk_ahead_rd)
    && (!mk_ahead_rd || mk_rd_addr == MASK_AW'(word_m_s1) + MASK_AW'(1))
    && (!bm_start_rd || mk_rd_addr == '0))
  else $error("registered mask read differs from stage 1");

  a_acc_lat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n [*ACC_LAT] ##1 o_line_acc |-> $past(
      beat_acc && i_s_axis_tlast, ACC_LAT
  ))
  else $error("line strobe not ACC_LAT after a last beat");

  a_tp_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tp_wr |-> (int'(o_tp_wr_addr) < DET_BANDS * BW))
  else $error("transposer write out of range");

  a_cursor_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (advance && (cur_bin_r + BIN_W'(1) < BIN_W'(DET_BANDS))) |-> next_valid_r)
  else $error("band map cursor ran ahead of its fetch");

  a_mask_swap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mk_swap |-> any_first_s1_r)
  else $error("mask copies swapped away from a first beat");

  a_mode_at_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_line_acc |-> (mode_r.in_force == o_line_ctx.segmented))
  else $error("mode in force differs from the accepted line");

  a_mode_change_restarts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_line_acc && o_line_ctx.mode_change |-> o_line_ctx.restart)
  else $error("mode change line without a restart");

  a_mode_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !accept |=> $stable(
      mode_r.in_force
  ))
  else $error("mode in force changed without an accepted line");

  a_one_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      {o_line_acc, o_drop_overrun, o_drop_table}
  ) <= 1)
  else $error("a line both accepted and dropped");
`endif

endmodule
