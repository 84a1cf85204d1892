// ============================================================================
// ino_regs_config.sv : register write channel, configuration and commands
// ============================================================================

module ino_regs_config
  import ino_pkg::*;
  import ino_regs_pkg::*;
#(
    parameter  int PIXELS    = 1024,
    parameter  int DET_BANDS = 64,
    parameter  int SEGMENTS  = 4,
    parameter  int TARGETS   = 0,
    localparam int STRB_W    = AXIL_DATA_W / 8,
    localparam int TW        = max2(TARGETS, 1),
    localparam int UNITS     = (TARGETS > 0) ? MAX_WINDOWS : WINDOWS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_alive,

    // AXI4-Lite write channels
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   i_s_axil_awvalid,
    output logic                   o_s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] i_s_axil_wdata,
    input  logic [     STRB_W-1:0] i_s_axil_wstrb,
    input  logic                   i_s_axil_wvalid,
    output logic                   o_s_axil_wready,
    output logic [            1:0] o_s_axil_bresp,
    output logic                   o_s_axil_bvalid,
    input  logic                   i_s_axil_bready,

    // Window engine
    output logic                   o_win_want,
    output logic [      UNITS-1:0] o_win_select,
    output logic [AXIL_ADDR_W-1:0] o_win_addr,
    output logic [AXIL_DATA_W-1:0] o_win_wdata,
    input  logic                   i_win_grant,
    input  logic                   i_win_done,
    input  logic                   i_win_err,

    // Upload state of the coefficient banks
    input logic i_upload_open,

    // Configuration
    output logic                  o_enable,
    output logic                  o_host_mode,
    output logic                  o_segmented,
    output logic [ SEGMENT_W-1:0] o_upload_seg,
    output logic [  SAMPLE_W-1:0] o_sat_level,
    output logic [       D_W-1:0] o_flag_thr,
    output logic [       D_W-1:0] o_excl_thr,
    output logic [   SHIFT_W-1:0] o_load_shift,
    output logic [          31:0] o_min_count,
    output logic [AXI_ADDR_W-1:0] o_ring_base,
    output logic [          31:0] o_ring_size,
    output logic [          31:0] o_ring_tail,
    output logic [     IRQ_W-1:0] o_irq_enable,
    output logic [     IRQ_W-1:0] o_irq_clear,

    // Command pulses
    output logic o_stats_restart,
    output logic o_bandmap_commit,
    output logic o_mask_commit,
    output logic o_upload_done,
    output logic o_writer_clear,
    output logic o_log_clear,

    // Matched-filter configuration, zero when TARGETS = 0
    output logic [DETECT_W-1:0]               o_detect,
    output logic [      TW-1:0][MF_THR_W-1:0] o_mf_thr,
    output logic [      TW-1:0][MF_THR_W-1:0] o_mf_excl_thr,
    output logic                              o_sig_commit
);

  // ==========================================================================
  // Declarations
  // ==========================================================================
  wr_state_e                           wr_state_r;
  wr_state_e                           wr_state_nxt;
  logic      [            STATE_W-1:0] wr_state_q;
  logic                                aw_take;
  logic                                w_take;
  logic                                b_take;
  logic                                aw_have_r;
  logic      [        WORD_ADDR_W-1:0] aw_word_q;
  logic      [        AXIL_ADDR_W-1:0] aw_addr_r;
  logic                                w_have_r;
  logic      [        AXIL_DATA_W-1:0] w_data_r;
  logic      [             STRB_W-1:0] w_strb_r;
  logic      [                    1:0] bresp_r;
  /* verilator lint_off UNUSEDSIGNAL */
  decode_t                             wr_decode;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                wr_local;
  logic                                wr_window;
  logic                                wr_error;
  logic                                wr_ctrl;
  logic                                wr_cmd;
  logic                                wr_sat_level;
  logic                                wr_flag_lo;
  logic                                wr_flag_hi;
  logic                                wr_excl_lo;
  logic                                wr_excl_hi;
  logic                                wr_load_shift;
  logic                                wr_min_count;
  logic                                wr_ring_base;
  logic                                wr_ring_size;
  logic                                wr_ring_tail;
  logic                                wr_irq_status;
  logic                                wr_irq_enable;
  logic                                wr_upload_seg;
  logic      [        AXIL_DATA_W-1:0] wr_merge;
  logic                                upload_seg_refused;

  logic      [             CTRL_W-1:0] ctrl_q;
  logic      [           SAMPLE_W-1:0] sat_q;
  logic      [                   31:0] flag_lo_q;
  logic      [                   15:0] flag_hi_q;
  logic      [                   31:0] excl_lo_q;
  logic      [                   15:0] excl_hi_q;
  logic      [            SHIFT_W-1:0] shift_q;
  logic      [                   31:0] min_count_q;
  logic      [AXI_ADDR_W-BASE_LSB-1:0] base_q;
  logic      [                   31:0] size_q;
  logic      [                   31:0] tail_q;
  logic      [              IRQ_W-1:0] irq_enable_q;
  logic      [          SEGMENT_W-1:0] upload_seg_q;
  logic      [              CMD_W-1:0] cmd_r;

  logic      [           DETECT_W-1:0] detect_q;
  logic                                detect_refused;
  logic                                mf_hit;
  logic      [        AXIL_DATA_W-1:0] mf_old;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  ino_regs_decode #(
      .PIXELS   (PIXELS),
      .DET_BANDS(DET_BANDS),
      .SEGMENTS (SEGMENTS),
      .TARGETS  (TARGETS),
      .WRITE    (1'b1)
  ) u_decode (
      .i_addr  (aw_addr_r),
      .o_decode(wr_decode)
  );

  // ==========================================================================
  // Write channel
  // ==========================================================================
  assign o_s_axil_awready = i_alive & ~aw_have_r & (wr_state_r == WR_IDLE);
  assign o_s_axil_wready = i_alive & ~w_have_r & (wr_state_r == WR_IDLE);
  assign o_s_axil_bvalid = (wr_state_r == WR_RESP);
  assign o_s_axil_bresp = bresp_r;

  assign aw_take = o_s_axil_awready & i_s_axil_awvalid;
  assign w_take = o_s_axil_wready & i_s_axil_wvalid;
  assign b_take = (wr_state_r == WR_RESP) & i_s_axil_bready;

  // Address and data taken, with their valid flags
  ino_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_aw_have (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (aw_take | b_take),
      .i_d    (aw_take),
      .o_q    (aw_have_r)
  );

  ino_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_w_have (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (w_take | b_take),
      .i_d    (w_take),
      .o_q    (w_have_r)
  );

  ino_tmr_reg #(
      .WIDTH      (WORD_ADDR_W),
      .RESET_VALUE('0)
  ) u_aw_addr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (aw_take),
      .i_d    (i_s_axil_awaddr[AXIL_ADDR_W-1:2]),
      .o_q    (aw_word_q)
  );

  assign aw_addr_r = {aw_word_q, 2'b00};

  ino_tmr_reg #(
      .WIDTH      (AXIL_DATA_W),
      .RESET_VALUE('0)
  ) u_w_data (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (w_take),
      .i_d    (i_s_axil_wdata),
      .o_q    (w_data_r)
  );

  ino_tmr_reg #(
      .WIDTH      (STRB_W),
      .RESET_VALUE('0)
  ) u_w_strb (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (w_take),
      .i_d    (i_s_axil_wstrb),
      .o_q    (w_strb_r)
  );

  // Local writes happen in the single WR_DECODE cycle
  assign wr_local  = (wr_state_r == WR_DECODE) & wr_decode.local_reg;
  assign wr_window = (wr_state_r == WR_DECODE) & wr_decode.window;

  always_comb begin
    wr_state_nxt = wr_state_r;
    unique case (wr_state_r)
      WR_IDLE:   wr_state_nxt = (aw_have_r && w_have_r) ? WR_DECODE : WR_IDLE;
      WR_DECODE: begin
        if (!wr_decode.window) begin
          wr_state_nxt = WR_RESP;
        end else if (i_win_grant) begin
          wr_state_nxt = WR_WINDOW;
        end
      end
      WR_WINDOW: wr_state_nxt = i_win_done ? WR_RESP : WR_WINDOW;
      WR_RESP:   wr_state_nxt = i_s_axil_bready ? WR_IDLE : WR_RESP;
      default:   wr_state_nxt = WR_IDLE;
    endcase
  end

  ino_tmr_reg #(
      .WIDTH      (STATE_W),
      .RESET_VALUE(WR_IDLE)
  ) u_wr_state (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (wr_state_nxt),
      .o_q    (wr_state_q)
  );

  assign wr_state_r = wr_state_e'(wr_state_q);

  // The response code stays plain, because an upset changes one response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bresp_r <= RESP_OKAY;
    end else if (wr_state_r == WR_DECODE && !wr_decode.window) begin
      bresp_r <= wr_error ? RESP_SLVERR : RESP_OKAY;
    end else if (wr_state_r == WR_WINDOW && i_win_done) begin
      bresp_r <= i_win_err ? RESP_SLVERR : RESP_OKAY;
    end
  end

  assign o_win_want   = wr_window;
  assign o_win_select = wr_decode.select[UNITS-1:0];
  assign o_win_addr   = wr_decode.offset;
  assign o_win_wdata  = w_data_r;

  // ==========================================================================
  // Register selects
  // ==========================================================================
  function automatic logic [AXIL_DATA_W-1:0] merge(input logic [AXIL_DATA_W-1:0] old,
                                                   input logic [AXIL_DATA_W-1:0] data,
                                                   input logic [STRB_W-1:0] strb);
    logic [AXIL_DATA_W-1:0] result;
    for (int b = 0; b < STRB_W; b++) begin
      result[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return result;
  endfunction

  // Old value of the addressed RW register, for partial strobes
  always_comb begin
    unique case (aw_addr_r)
      REG_CTRL:        wr_merge = merge(32'({detect_q, ctrl_q}), w_data_r, w_strb_r);
      REG_SAT_LEVEL:   wr_merge = merge(32'(sat_q), w_data_r, w_strb_r);
      REG_FLAG_THR_LO: wr_merge = merge(flag_lo_q, w_data_r, w_strb_r);
      REG_FLAG_THR_HI: wr_merge = merge(32'(flag_hi_q), w_data_r, w_strb_r);
      REG_EXCL_THR_LO: wr_merge = merge(excl_lo_q, w_data_r, w_strb_r);
      REG_EXCL_THR_HI: wr_merge = merge(32'(excl_hi_q), w_data_r, w_strb_r);
      REG_LOAD_SHIFT:  wr_merge = merge(32'(shift_q), w_data_r, w_strb_r);
      REG_MIN_COUNT:   wr_merge = merge(min_count_q, w_data_r, w_strb_r);
      REG_RING_BASE:   wr_merge = merge({base_q, {BASE_LSB{1'b0}}}, w_data_r, w_strb_r);
      REG_RING_SIZE:   wr_merge = merge(size_q, w_data_r, w_strb_r);
      REG_RING_TAIL:   wr_merge = merge(tail_q, w_data_r, w_strb_r);
      REG_IRQ_ENABLE:  wr_merge = merge(32'(irq_enable_q), w_data_r, w_strb_r);
      REG_UPLOAD_SEG:  wr_merge = merge(32'(upload_seg_q), w_data_r, w_strb_r);
      default:         wr_merge = merge(mf_old, w_data_r, w_strb_r);
    endcase
  end

  // The whole word is compared, so a segment number with high bits set is
  // refused instead of wrapping onto a valid segment
  assign upload_seg_refused = (wr_merge >= AXIL_DATA_W'(SEGMENTS)) |
      (i_upload_open & (wr_merge[SEGMENT_W-1:0] != upload_seg_q));

  always_comb begin
    wr_error = 1'b0;
    if (!wr_decode.window) begin
      unique case (aw_addr_r)
        REG_CMD, REG_SAT_LEVEL, REG_FLAG_THR_LO, REG_FLAG_THR_HI,
        REG_EXCL_THR_LO, REG_EXCL_THR_HI, REG_LOAD_SHIFT, REG_MIN_COUNT,
        REG_RING_BASE, REG_RING_SIZE, REG_RING_TAIL, REG_IRQ_STATUS,
        REG_IRQ_ENABLE:
        wr_error = 1'b0;
        REG_CTRL: wr_error = detect_refused;
        REG_UPLOAD_SEG: wr_error = upload_seg_refused;
        default: wr_error = ~mf_hit;
      endcase
    end
  end

  assign wr_ctrl       = wr_local & (aw_addr_r == REG_CTRL) & ~detect_refused;
  assign wr_cmd        = wr_local & (aw_addr_r == REG_CMD);
  assign wr_sat_level  = wr_local & (aw_addr_r == REG_SAT_LEVEL);
  assign wr_flag_lo    = wr_local & (aw_addr_r == REG_FLAG_THR_LO);
  assign wr_flag_hi    = wr_local & (aw_addr_r == REG_FLAG_THR_HI);
  assign wr_excl_lo    = wr_local & (aw_addr_r == REG_EXCL_THR_LO);
  assign wr_excl_hi    = wr_local & (aw_addr_r == REG_EXCL_THR_HI);
  assign wr_load_shift = wr_local & (aw_addr_r == REG_LOAD_SHIFT);
  assign wr_min_count  = wr_local & (aw_addr_r == REG_MIN_COUNT);
  assign wr_ring_base  = wr_local & (aw_addr_r == REG_RING_BASE);
  assign wr_ring_size  = wr_local & (aw_addr_r == REG_RING_SIZE);
  assign wr_ring_tail  = wr_local & (aw_addr_r == REG_RING_TAIL);
  assign wr_irq_status = wr_local & (aw_addr_r == REG_IRQ_STATUS);
  assign wr_irq_enable = wr_local & (aw_addr_r == REG_IRQ_ENABLE);
  assign wr_upload_seg = wr_local & (aw_addr_r == REG_UPLOAD_SEG) & ~upload_seg_refused;

  // ==========================================================================
  // Configuration registers
  // ==========================================================================
  ino_tmr_reg #(
      .WIDTH      (CTRL_W),
      .RESET_VALUE('0)
  ) u_ctrl (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (wr_ctrl),
      .i_d    (wr_merge[CTRL_W-1:0]),
      .o_q    (ctrl_q)
  );

  ino_tmr_reg #(
      .WIDTH      (SAMPLE_W),
      .RESET_VALUE(SAT_RESET)
  ) u_sat_level (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (wr_sat_level),
      .i_d    (wr_merge[SAMPLE_W-1:0]),
      .o_q    (sat_q)
  );

  ino_tmr_reg #(
      .WIDTH      (32),
      .RESET_VALUE('0)
  ) u_flag_lo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (wr_flag_lo),
      .i_d    (wr_merge),
      .o_q    (flag_lo_q)
  );

  ino_tmr_reg #(
      .WIDTH      (16),
      .RESET_VALUE(THR_HI_RESET)
  ) u_flag_hi (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (wr_flag_hi),
      .i_d    (wr_merge[15:0]),
      .o_q    (flag_hi_q)
  );

  ino_tmr_reg #(
      .WIDTH      (32),
      .RESET_VALUE('0)
  ) u_excl_lo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (wr_excl_lo),
      .i_d    (wr_merge),
      .o_q    (excl_lo_q)
  );

  ino_tmr_reg #(
      .WIDTH      (16),
      .RESET_VALUE(THR_HI_RESET)
  ) u_excl_hi (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (wr_excl_hi),
      .i_d    (wr_merge[15:0]),
      .o_q    (excl_hi_q)
  );

  ino_tmr_reg #(
      .WIDTH      (SHIFT_W),
      .RESET_VALUE(SHIFT_RESET)
  ) u_load_shift (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (wr_load_shift),
      .i_d    (wr_merge[SHIFT_W-1:0]),
      .o_q    (shift_q)
  );

  ino_tmr_reg #(
      .WIDTH      (32),
      .RESET_VALUE('0)
  ) u_min_count (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (wr_min_count),
      .i_d    (wr_merge),
      .o_q    (min_count_q)
  );

  ino_tmr_reg #(
      .WIDTH      (AXI_ADDR_W - BASE_LSB),
      .RESET_VALUE('0)
  ) u_ring_base (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (wr_ring_base),
      .i_d    (wr_merge[AXI_ADDR_W-1:BASE_LSB]),
      .o_q    (base_q)
  );

  ino_tmr_reg #(
      .WIDTH      (32),
      .RESET_VALUE('0)
  ) u_ring_size (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (wr_ring_size),
      .i_d    (wr_merge),
      .o_q    (size_q)
  );

  ino_tmr_reg #(
      .WIDTH      (32),
      .RESET_VALUE('0)
  ) u_ring_tail (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (wr_ring_tail),
      .i_d    (wr_merge),
      .o_q    (tail_q)
  );

  ino_tmr_reg #(
      .WIDTH      (IRQ_W),
      .RESET_VALUE('0)
  ) u_irq_enable (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (wr_irq_enable),
      .i_d    (wr_merge[IRQ_W-1:0]),
      .o_q    (irq_enable_q)
  );

  ino_tmr_reg #(
      .WIDTH      (SEGMENT_W),
      .RESET_VALUE('0)
  ) u_upload_seg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (wr_upload_seg),
      .i_d    (wr_merge[SEGMENT_W-1:0]),
      .o_q    (upload_seg_q)
  );

  assign o_enable     = ctrl_q[CTRL_ENABLE];
  assign o_host_mode  = ctrl_q[CTRL_HOST_MODE];
  assign o_segmented  = ctrl_q[CTRL_SEGMENTED];
  assign o_upload_seg = upload_seg_q;
  assign o_sat_level  = sat_q;
  assign o_flag_thr   = {flag_hi_q, flag_lo_q};
  assign o_excl_thr   = {excl_hi_q, excl_lo_q};
  assign o_load_shift = shift_q;
  assign o_min_count  = min_count_q;
  assign o_ring_base  = {base_q, {BASE_LSB{1'b0}}};
  assign o_ring_size  = size_q;
  assign o_ring_tail  = tail_q;
  assign o_irq_enable = irq_enable_q;

  // Bits that a host write clears in IRQ_STATUS
  assign o_irq_clear  = wr_irq_status ? wr_merge[IRQ_W-1:0] : '0;

  // ==========================================================================
  // Commands
  // ==========================================================================
  // The pulses are voted like the configuration, because one upset here
  // would act as a host command, such as an UPLOAD_DONE in mid-upload that
  // swaps in a half-written bank.
  ino_tmr_reg #(
      .WIDTH      (CMD_W),
      .RESET_VALUE('0)
  ) u_cmd (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    ((wr_cmd && w_strb_r[0]) ? w_data_r[CMD_W-1:0] : '0),
      .o_q    (cmd_r)
  );

  assign o_stats_restart  = cmd_r[0];
  assign o_bandmap_commit = cmd_r[1];
  assign o_mask_commit    = cmd_r[2];
  assign o_upload_done    = cmd_r[3];
  assign o_writer_clear   = cmd_r[4];
  assign o_log_clear      = cmd_r[5];

  // ==========================================================================
  // Matched-filter registers
  // ==========================================================================
  if (TARGETS > 0) begin : g_mf
    logic [TW-1:0][MF_THR_W-1:0] thr_q;
    logic [TW-1:0][MF_THR_W-1:0] excl_q;
    logic [TW-1:0]               thr_hit;
    logic [TW-1:0]               excl_hit;

    // DETECT 3 is reserved, so a CTRL write that holds it is refused whole
    assign detect_refused = (wr_merge[CTRL_DETECT+:DETECT_W] == DETECT_W'(3));

    ino_tmr_reg #(
        .WIDTH      (DETECT_W),
        .RESET_VALUE(DETECT_RX)
    ) u_detect (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (wr_ctrl),
        .i_d    (wr_merge[CTRL_DETECT+:DETECT_W]),
        .o_q    (detect_q)
    );

    // Thresholds
    for (genvar k = 0; k < TARGETS; k++) begin : g_target
      assign thr_hit[k]  = (aw_addr_r == REG_MF_THR + AXIL_ADDR_W'(4 * k));
      assign excl_hit[k] = (aw_addr_r == REG_MF_EXCL_THR + AXIL_ADDR_W'(4 * k));

      ino_tmr_reg #(
          .WIDTH      (MF_THR_W),
          .RESET_VALUE(MF_THR_RESET)
      ) u_thr (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_en   (wr_local & thr_hit[k]),
          .i_d    (wr_merge),
          .o_q    (thr_q[k])
      );

      ino_tmr_reg #(
          .WIDTH      (MF_THR_W),
          .RESET_VALUE(MF_THR_RESET)
      ) u_excl_thr (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_en   (wr_local & excl_hit[k]),
          .i_d    (wr_merge),
          .o_q    (excl_q[k])
      );
    end

    assign mf_hit = |{thr_hit, excl_hit};

    always_comb begin
      mf_old = '0;
      for (int k = 0; k < TARGETS; k++) begin
        if (thr_hit[k]) begin
          mf_old = thr_q[k];
        end
        if (excl_hit[k]) begin
          mf_old = excl_q[k];
        end
      end
    end

    // Commit strobe, voted like the other commands
    ino_tmr_reg #(
        .WIDTH      (1),
        .RESET_VALUE(1'b0)
    ) u_sig_commit (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (1'b1),
        .i_d    (wr_cmd & w_strb_r[0] & w_data_r[CMD_SIG_COMMIT]),
        .o_q    (o_sig_commit)
    );

    assign o_detect      = detect_q;
    assign o_mf_thr      = thr_q;
    assign o_mf_excl_thr = excl_q;
  end else begin : g_no_mf
    assign detect_refused = 1'b0;
    assign detect_q       = '0;
    assign mf_hit         = 1'b0;
    assign mf_old         = '0;
    assign o_detect       = '0;
    assign o_mf_thr       = '0;
    assign o_mf_excl_thr  = '0;
    assign o_sig_commit   = 1'b0;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_bvalid_stable :
  assert property (i_rst_n && o_s_axil_bvalid && !i_s_axil_bready |=> o_s_axil_bvalid && $stable(
      o_s_axil_bresp
  ));
  a_no_ready_in_reset :
  assert property (!i_alive |-> !o_s_axil_awready && !o_s_axil_wready);
  a_grant_in_decode :
  assert property (i_win_grant |-> wr_window);
  a_address_and_data_held :
  assert property (wr_state_r != WR_IDLE |-> aw_have_r && w_have_r);
  a_upload_seg_in_range :
  assert property (int'(upload_seg_q) < SEGMENTS);
  a_upload_seg_held_while_open :
  assert property (i_rst_n ##1 $changed(upload_seg_q) |-> !$past(i_upload_open));
  a_upload_seg_refused_kept :
  assert property (i_rst_n && wr_local && aw_addr_r == REG_UPLOAD_SEG && upload_seg_refused
                   |=> $stable(
      upload_seg_q
  ));
  a_detect_not_reserved :
  assert property (detect_q != DETECT_W'(3));
  a_detect_refused_answered :
  assert property (i_rst_n && wr_local && aw_addr_r == REG_CTRL && detect_refused
                   |=> o_s_axil_bvalid && o_s_axil_bresp == RESP_SLVERR && $stable(
      ctrl_q
  ));
  a_upload_seg_refused_answered :
  assert property (i_rst_n && wr_local && aw_addr_r == REG_UPLOAD_SEG && upload_seg_refused
                   |=> o_s_axil_bvalid && o_s_axil_bresp == RESP_SLVERR);
`endif

endmodule
