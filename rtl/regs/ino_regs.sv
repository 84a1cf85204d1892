// ============================================================================
// ino_regs.sv : AXI4-Lite register file, interrupts and counters
// ============================================================================

module ino_regs
  import ino_pkg::*;
#(
    parameter  int PIXELS        = 1024,
    parameter  int IN_BANDS      = 256,
    parameter  int DET_BANDS     = 64,
    parameter  int LANES         = 4,
    parameter  int BLOCK_LINES   = 8,
    parameter  int WINDOW_BLOCKS = 8,
    localparam int STRB_W        = AXIL_DATA_W / 8,
    localparam int OUTCOME_W     = 4,
    localparam int CAUSE_W       = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite slave
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
    input  logic [            2:0] i_s_axil_awprot,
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
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXIL_ADDR_W-1:0] i_s_axil_araddr,
    input  logic [            2:0] i_s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   i_s_axil_arvalid,
    output logic                   o_s_axil_arready,
    output logic [AXIL_DATA_W-1:0] o_s_axil_rdata,
    output logic [            1:0] o_s_axil_rresp,
    output logic                   o_s_axil_rvalid,
    input  logic                   i_s_axil_rready,

    // Configuration
    output logic                  o_enable,
    output logic                  o_host_mode,
    output logic [  SAMPLE_W-1:0] o_sat_level,
    output logic [       D_W-1:0] o_flag_thr,
    output logic [       D_W-1:0] o_excl_thr,
    output logic [   SHIFT_W-1:0] o_load_shift,
    output logic [          31:0] o_min_count,
    output logic [AXI_ADDR_W-1:0] o_ring_base,
    output logic [          31:0] o_ring_size,
    output logic [          31:0] o_ring_tail,

    // Command pulses
    output logic o_stats_restart,
    output logic o_bandmap_commit,
    output logic o_mask_commit,
    output logic o_upload_done,
    output logic o_writer_clear,
    output logic o_log_clear,

    // Unit windows
    output host_req_t o_bandmap_req,
    input  host_rsp_t i_bandmap_rsp,
    output host_req_t o_mask_req,
    input  host_rsp_t i_mask_rsp,
    output host_req_t o_coef_req,
    input  host_rsp_t i_coef_rsp,
    output host_req_t o_diag_req,
    input  host_rsp_t i_diag_rsp,
    output host_req_t o_log_req,
    input  host_rsp_t i_log_rsp,

    // Status
    input logic i_ready,
    input logic i_bandmap_busy,
    input logic i_mask_busy,
    input logic i_bandmap_refused,
    input logic i_bandmap_refuse,
    input logic i_table_err,
    input logic i_writer_err,
    input logic i_writer_wait,
    input logic i_active_valid,
    input logic i_active_host,
    input logic i_active_bank,
    input logic i_pending,
    input logic i_stale,
    input logic i_upload_open,
    input logic i_fact_running,

    // Event pulses
    input logic i_line_acc,
    input logic i_drop_short,
    input logic i_drop_long,
    input logic i_drop_overrun,
    input logic i_drop_table,
    input logic i_rec_drop_full,
    input logic i_rec_drop_uncorr,
    input logic i_rec_written,
    input logic i_fact_start,
    input logic i_line_done,
    input logic i_log_uncorr,

    // Performance and ring
    input logic [31:0] i_line_period,
    input logic [31:0] i_busy_cycles,
    input logic [31:0] i_ring_head,

    // Factorization run outcome, one cycle
    input logic [OUTCOME_W-1:0] i_fact_outcome,
    input logic [  CAUSE_W-1:0] i_fact_cause,

    output logic o_irq
);

  // ==========================================================================
  // Register offsets
  // ==========================================================================
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUILD0 = 16'h0004;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUILD1 = 16'h0008;
  localparam logic [AXIL_ADDR_W-1:0] REG_SLOT_CYCLES = 16'h000C;
  localparam logic [AXIL_ADDR_W-1:0] REG_REC_BASE = 16'h0010;
  localparam logic [AXIL_ADDR_W-1:0] REG_LINE_MIN = 16'h0014;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL = 16'h0020;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMD = 16'h0024;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 16'h0028;
  localparam logic [AXIL_ADDR_W-1:0] REG_SAT_LEVEL = 16'h0030;
  localparam logic [AXIL_ADDR_W-1:0] REG_FLAG_THR_LO = 16'h0034;
  localparam logic [AXIL_ADDR_W-1:0] REG_FLAG_THR_HI = 16'h0038;
  localparam logic [AXIL_ADDR_W-1:0] REG_EXCL_THR_LO = 16'h003C;
  localparam logic [AXIL_ADDR_W-1:0] REG_EXCL_THR_HI = 16'h0040;
  localparam logic [AXIL_ADDR_W-1:0] REG_LOAD_SHIFT = 16'h0044;
  localparam logic [AXIL_ADDR_W-1:0] REG_MIN_COUNT = 16'h0048;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_BASE = 16'h0050;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_SIZE = 16'h0054;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_HEAD = 16'h0058;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_TAIL = 16'h005C;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 16'h0060;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 16'h0064;
  localparam logic [AXIL_ADDR_W-1:0] REG_COUNTERS = 16'h0070;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUSY_CYCLES = 16'h0094;
  localparam logic [AXIL_ADDR_W-1:0] REG_LINE_PERIOD = 16'h0098;
  localparam logic [AXIL_ADDR_W-1:0] REG_FACT_COUNTERS = 16'h009C;
  localparam logic [AXIL_ADDR_W-1:0] REG_FACT_STATUS = 16'h00BC;
  localparam logic [AXIL_ADDR_W-1:0] REG_W_EXP = 16'h0400;

  // Window bases and ends (exclusive)
  localparam logic [AXIL_ADDR_W-1:0] LOG_BASE = 16'h0100;
  localparam logic [AXIL_ADDR_W-1:0] LOG_END = 16'h0400;
  localparam logic [AXIL_ADDR_W-1:0] BANDMAP_BASE = 16'h1000;
  localparam logic [AXIL_ADDR_W-1:0] MASK_BASE = 16'h1400;
  localparam logic [AXIL_ADDR_W-1:0] DIAG_BASE = 16'h2000;
  localparam logic [AXIL_ADDR_W-1:0] DIAG_END = 16'h2400;
  localparam logic [AXIL_ADDR_W-1:0] MU_BASE = 16'h4000;
  localparam logic [AXIL_ADDR_W-1:0] W_BASE = 16'h8000;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int MASK_WORDS = ceil_div(PIXELS, 32);
  localparam int TRI = tri_entries(DET_BANDS);
  localparam int WINDOWS = 5;
  localparam int WIN_BANDMAP = 0;
  localparam int WIN_MASK = 1;
  localparam int WIN_COEF = 2;
  localparam int WIN_DIAG = 3;
  localparam int WIN_LOG = 4;
  localparam int TIMEOUT = 64;
  localparam int COUNTERS = 9;
  localparam int FACT_COUNTERS = 8;
  localparam int FACT_INDEX_W = $clog2(FACT_COUNTERS);
  localparam int IRQ_W = 9;
  localparam int CMD_W = 6;
  localparam int STATUS_W = 15;
  localparam int BASE_LSB = 4;

  localparam logic [31:0] ID_VALUE = 32'h494E_5244;
  localparam logic [31:0] BUILD0 = {
    11'd0, 4'(WINDOW_BLOCKS), 5'(BLOCK_LINES), 4'(LANES), 8'(DET_BANDS)
  };
  localparam logic [31:0] BUILD1 = {7'd0, 9'(IN_BANDS), 4'd0, 12'(PIXELS)};
  localparam logic [31:0] SLOT_VALUE = 32'(slot_cycles(DET_BANDS, LANES));
  localparam logic [31:0] REC_VALUE = 32'(rec_base(DET_BANDS, LANES));
  localparam logic [31:0] LMIN_VALUE = 32'(line_min(PIXELS, DET_BANDS, LANES));

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Reset values
  localparam logic [SAMPLE_W-1:0] SAT_RESET = 16'h3FFF;
  localparam logic [15:0] THR_HI_RESET = 16'hFFFF;
  localparam logic [SHIFT_W-1:0] SHIFT_RESET = 6'd8;

  // Counter slots
  localparam int CNT_LINES_ACCEPTED = 0;
  localparam int CNT_LINES_SHORT = 1;
  localparam int CNT_LINES_LONG = 2;
  localparam int CNT_LINES_OVERRUN = 3;
  localparam int CNT_LINES_TABLE = 4;
  localparam int CNT_REC_DROP_FULL = 5;
  localparam int CNT_REC_DROP_UNC = 6;
  localparam int CNT_RECORDS = 7;
  localparam int CNT_PIVOT_FAILS = 8;

  // Factorization counter slots, from REG_FACT_COUNTERS
  localparam int FCNT_ABORTS = 0;
  localparam int FCNT_LOW_COUNTS = 1;
  localparam int FCNT_RUNS = 2;
  localparam int FCNT_RANGE_FAILS = 3;
  localparam int FCNT_DISCARDS = 4;
  localparam int FCNT_STOPS = 5;
  localparam int FCNT_ABANDONS = 6;
  localparam int FCNT_STARTS = 7;

  // Run outcome codes, as FACT_STATUS.OUTCOME
  localparam logic [OUTCOME_W-1:0] OUTCOME_NONE = 4'd0;
  localparam logic [OUTCOME_W-1:0] OUTCOME_GOOD = 4'd1;
  localparam logic [OUTCOME_W-1:0] OUTCOME_LOW = 4'd2;
  localparam logic [OUTCOME_W-1:0] OUTCOME_PIVOT = 4'd3;
  localparam logic [OUTCOME_W-1:0] OUTCOME_RANGE = 4'd4;
  localparam logic [OUTCOME_W-1:0] OUTCOME_ABORT = 4'd5;
  localparam logic [OUTCOME_W-1:0] OUTCOME_DISCARD = 4'd6;
  localparam logic [OUTCOME_W-1:0] OUTCOME_STOP = 4'd7;
  localparam logic [OUTCOME_W-1:0] OUTCOME_ABANDON = 4'd8;

  // Interrupt bits
  localparam int IRQ_LINE_DONE = 0;
  localparam int IRQ_LINE_DROP = 1;
  localparam int IRQ_UNCORR = 2;
  localparam int IRQ_WRITER_ERR = 3;
  localparam int IRQ_PIVOT = 4;
  localparam int IRQ_REC_DROP = 5;
  localparam int IRQ_REFUSED = 6;
  localparam int IRQ_TABLE_ERR = 7;
  localparam int IRQ_LOW_COUNT = 8;

  typedef enum logic [1:0] {
    WR_IDLE,
    WR_DECODE,
    WR_WINDOW,
    WR_RESP
  } wr_state_e;

  typedef enum logic [1:0] {
    RD_IDLE,
    RD_DECODE,
    RD_WINDOW,
    RD_RESP
  } rd_state_e;

  // Decoded access
  typedef struct packed {
    logic                   local_reg;   // handled here
    logic                   window;      // forwarded to a unit
    logic                   write_only;  // reads as zero
    logic [WINDOWS-1:0]     select;
    logic [AXIL_ADDR_W-1:0] offset;      // offset inside the window
  } decode_t;

  // ==========================================================================
  // Declarations
  // ==========================================================================
  logic                                alive_r;

  wr_state_e                           wr_state_r;
  wr_state_e                           wr_state_nxt;
  logic                                aw_have_r;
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

  rd_state_e                           rd_state_r;
  rd_state_e                           rd_state_nxt;
  logic      [        AXIL_ADDR_W-1:0] ar_addr_r;
  logic      [        AXIL_DATA_W-1:0] rdata_r;
  logic      [                    1:0] rresp_r;
  decode_t                             rd_decode;
  logic                                rd_window;
  logic      [        AXIL_DATA_W-1:0] local_rdata;
  logic                                local_rvalid;

  logic                                win_start;
  logic                                win_grant_rd;
  logic                                win_grant_wr;
  logic                                win_busy;
  logic                                win_done;
  logic                                win_err;
  logic      [        AXIL_DATA_W-1:0] win_rdata;
  host_req_t [            WINDOWS-1:0] win_req;
  host_rsp_t [            WINDOWS-1:0] win_rsp;

  logic      [        AXIL_DATA_W-1:0] wr_merge;

  // Configuration
  logic      [                    1:0] ctrl_q;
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

  logic      [              CMD_W-1:0] cmd_r;
  logic      [              IRQ_W-1:0] irq_status_r;
  logic      [              IRQ_W-1:0] irq_status_nxt;
  logic      [              IRQ_W-1:0] irq_set;
  logic      [              IRQ_W-1:0] irq_clear;
  logic                                irq_r;
  logic                                writer_err_r;
  logic                                table_err_r;
  logic                                low_count_r;
  logic                                pivot_event;
  logic      [          OUTCOME_W-1:0] outcome_r;
  logic      [            CAUSE_W-1:0] cause_r;

  logic      [                   31:0] count_r        [COUNTERS];
  logic      [           COUNTERS-1:0] count_inc;
  logic      [                    3:0] counter_index;
  logic      [           STATUS_W-1:0] status;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  function automatic logic in_range(input logic [AXIL_ADDR_W-1:0] addr,
                                    input logic [AXIL_ADDR_W-1:0] base, input int words);
    return (addr >= base) && ({1'b0, addr} < {1'b0, base} + (AXIL_ADDR_W + 1)'(4 * words));
  endfunction

  function automatic decode_t decode(input logic [AXIL_ADDR_W-1:0] addr, input logic write);
    decode_t result;
    result = '0;
    if (addr >= LOG_BASE && addr < LOG_END) begin
      result.window = ~write;
      result.select[WIN_LOG] = 1'b1;
      result.offset = addr - LOG_BASE;
    end else if (addr[AXIL_ADDR_W-1:2] == REG_W_EXP[AXIL_ADDR_W-1:2]) begin
      result.window = 1'b1;
      result.select[WIN_COEF] = 1'b1;
      result.offset = '0;
    end else if (in_range(addr, BANDMAP_BASE, DET_BANDS)) begin
      result.window = 1'b1;
      result.select[WIN_BANDMAP] = 1'b1;
      result.offset = addr - BANDMAP_BASE;
    end else if (in_range(addr, MASK_BASE, MASK_WORDS)) begin
      result.window = 1'b1;
      result.select[WIN_MASK] = 1'b1;
      result.offset = addr - MASK_BASE;
    end else if (addr >= DIAG_BASE && addr < DIAG_END) begin
      result.window = 1'b1;
      result.select[WIN_DIAG] = 1'b1;
      result.offset = addr - DIAG_BASE;
    end else if (in_range(addr, MU_BASE, DET_BANDS) || in_range(addr, W_BASE, TRI)) begin
      // Write-only upload windows read as zero without a unit access
      result.window = write;
      result.write_only = ~write;
      result.select[WIN_COEF] = 1'b1;
      result.offset = addr;
    end else if (addr < LOG_BASE) begin
      result.local_reg = 1'b1;
    end
    return result;
  endfunction

  assign wr_decode = decode(aw_addr_r, 1'b1);
  assign rd_decode = decode(ar_addr_r, 1'b0);

  // ==========================================================================
  // Write channel
  // ==========================================================================
  assign o_s_axil_awready = alive_r & ~aw_have_r & (wr_state_r == WR_IDLE);
  assign o_s_axil_wready = alive_r & ~w_have_r & (wr_state_r == WR_IDLE);
  assign o_s_axil_bvalid = (wr_state_r == WR_RESP);
  assign o_s_axil_bresp = bresp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_have_r <= 1'b0;
      w_have_r  <= 1'b0;
    end else begin
      if (o_s_axil_awready && i_s_axil_awvalid) begin
        aw_have_r <= 1'b1;
      end else if (wr_state_r == WR_RESP && i_s_axil_bready) begin
        aw_have_r <= 1'b0;
      end
      if (o_s_axil_wready && i_s_axil_wvalid) begin
        w_have_r <= 1'b1;
      end else if (wr_state_r == WR_RESP && i_s_axil_bready) begin
        w_have_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_s_axil_awready && i_s_axil_awvalid) begin
      aw_addr_r <= {i_s_axil_awaddr[AXIL_ADDR_W-1:2], 2'b00};
    end
    if (o_s_axil_wready && i_s_axil_wvalid) begin
      w_data_r <= i_s_axil_wdata;
      w_strb_r <= i_s_axil_wstrb;
    end
  end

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
        end else if (win_grant_wr) begin
          wr_state_nxt = WR_WINDOW;
        end
      end
      WR_WINDOW: wr_state_nxt = win_done ? WR_RESP : WR_WINDOW;
      WR_RESP:   wr_state_nxt = i_s_axil_bready ? WR_IDLE : WR_RESP;
      default:   wr_state_nxt = WR_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_state_r <= WR_IDLE;
      bresp_r    <= RESP_OKAY;
    end else begin
      wr_state_r <= wr_state_nxt;
      if (wr_state_r == WR_DECODE && !wr_decode.window) begin
        bresp_r <= wr_error ? RESP_SLVERR : RESP_OKAY;
      end else if (wr_state_r == WR_WINDOW && win_done) begin
        bresp_r <= win_err ? RESP_SLVERR : RESP_OKAY;
      end
    end
  end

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
      REG_CTRL:        wr_merge = merge(32'(ctrl_q), w_data_r, w_strb_r);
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
      default:         wr_merge = merge('0, w_data_r, w_strb_r);
    endcase
  end

  always_comb begin
    wr_error = 1'b0;
    if (!wr_decode.window) begin
      unique case (aw_addr_r)
        REG_CTRL, REG_CMD, REG_SAT_LEVEL, REG_FLAG_THR_LO, REG_FLAG_THR_HI,
        REG_EXCL_THR_LO, REG_EXCL_THR_HI, REG_LOAD_SHIFT, REG_MIN_COUNT,
        REG_RING_BASE, REG_RING_SIZE, REG_RING_TAIL, REG_IRQ_STATUS,
        REG_IRQ_ENABLE:
        wr_error = 1'b0;
        default: wr_error = 1'b1;
      endcase
    end
  end

  assign wr_ctrl       = wr_local & (aw_addr_r == REG_CTRL);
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

  // ==========================================================================
  // Configuration registers
  // ==========================================================================
  ino_tmr_reg #(
      .WIDTH      (2),
      .RESET_VALUE('0)
  ) u_ctrl (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (wr_ctrl),
      .i_d    (wr_merge[1:0]),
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

  assign o_enable     = ctrl_q[0];
  assign o_host_mode  = ctrl_q[1];
  assign o_sat_level  = sat_q;
  assign o_flag_thr   = {flag_hi_q, flag_lo_q};
  assign o_excl_thr   = {excl_hi_q, excl_lo_q};
  assign o_load_shift = shift_q;
  assign o_min_count  = min_count_q;
  assign o_ring_base  = {base_q, {BASE_LSB{1'b0}}};
  assign o_ring_size  = size_q;
  assign o_ring_tail  = tail_q;

  // ==========================================================================
  // Commands
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_r <= '0;
    end else begin
      cmd_r <= (wr_cmd && w_strb_r[0]) ? w_data_r[CMD_W-1:0] : '0;
    end
  end

  assign o_stats_restart  = cmd_r[0];
  assign o_bandmap_commit = cmd_r[1];
  assign o_mask_commit    = cmd_r[2];
  assign o_upload_done    = cmd_r[3];
  assign o_writer_clear   = cmd_r[4];
  assign o_log_clear      = cmd_r[5];

  // ==========================================================================
  // Interrupts
  // ==========================================================================
  always_comb begin
    irq_set                 = '0;
    irq_set[IRQ_LINE_DONE]  = i_line_done;
    irq_set[IRQ_LINE_DROP]  = i_drop_short | i_drop_long | i_drop_overrun | i_drop_table;
    irq_set[IRQ_UNCORR]     = i_log_uncorr;
    irq_set[IRQ_WRITER_ERR] = i_writer_err & ~writer_err_r;
    irq_set[IRQ_PIVOT]      = pivot_event;
    irq_set[IRQ_REC_DROP]   = i_rec_drop_full | i_rec_drop_uncorr;
    irq_set[IRQ_REFUSED]    = i_bandmap_refuse;
    irq_set[IRQ_TABLE_ERR]  = i_table_err & ~table_err_r;
    irq_set[IRQ_LOW_COUNT]  = i_fact_outcome == OUTCOME_LOW;
  end

  // A hardware set wins over a host clear in the same cycle
  assign irq_clear      = wr_irq_status ? wr_merge[IRQ_W-1:0] : '0;
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_set;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r        <= 1'b0;
      writer_err_r <= 1'b0;
      table_err_r  <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_r        <= |(irq_status_r & irq_enable_q);
      writer_err_r <= i_writer_err;
      table_err_r  <= i_table_err;
    end
  end

  assign o_irq = irq_r;

  // ==========================================================================
  // Factorization outcome
  // ==========================================================================
  assign pivot_event = (i_fact_outcome == OUTCOME_PIVOT) || (i_fact_outcome == OUTCOME_RANGE);

  // Set by a run that ends on a low count, cleared when the next run starts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_count_r <= 1'b0;
    end else if (i_fact_outcome == OUTCOME_LOW) begin
      low_count_r <= 1'b1;
    end else if (i_fact_start) begin
      low_count_r <= 1'b0;
    end
  end

  // Last outcome, and the causes when it was a discard
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outcome_r <= OUTCOME_NONE;
      cause_r   <= '0;
    end else if (i_fact_outcome != OUTCOME_NONE) begin
      outcome_r <= i_fact_outcome;
      cause_r   <= (i_fact_outcome == OUTCOME_DISCARD) ? i_fact_cause : '0;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  always_comb begin
    count_inc                     = '0;
    count_inc[CNT_LINES_ACCEPTED] = i_line_acc;
    count_inc[CNT_LINES_SHORT]    = i_drop_short;
    count_inc[CNT_LINES_LONG]     = i_drop_long;
    count_inc[CNT_LINES_OVERRUN]  = i_drop_overrun;
    count_inc[CNT_LINES_TABLE]    = i_drop_table;
    count_inc[CNT_REC_DROP_FULL]  = i_rec_drop_full;
    count_inc[CNT_REC_DROP_UNC]   = i_rec_drop_uncorr;
    count_inc[CNT_RECORDS]        = i_rec_written;
    count_inc[CNT_PIVOT_FAILS]    = pivot_event;
  end

  // Factorization counters, read through their own index
  logic [             31:0] fact_count_r   [FACT_COUNTERS];
  logic [FACT_COUNTERS-1:0] fact_count_inc;
  logic [ FACT_INDEX_W-1:0] fact_index;

  always_comb begin
    fact_count_inc                   = '0;
    fact_count_inc[FCNT_ABORTS]      = i_fact_outcome == OUTCOME_ABORT;
    fact_count_inc[FCNT_LOW_COUNTS]  = i_fact_outcome == OUTCOME_LOW;
    fact_count_inc[FCNT_RUNS]        = i_fact_outcome == OUTCOME_GOOD;
    fact_count_inc[FCNT_RANGE_FAILS] = i_fact_outcome == OUTCOME_RANGE;
    fact_count_inc[FCNT_DISCARDS]    = i_fact_outcome == OUTCOME_DISCARD;
    fact_count_inc[FCNT_STOPS]       = i_fact_outcome == OUTCOME_STOP;
    fact_count_inc[FCNT_ABANDONS]    = i_fact_outcome == OUTCOME_ABANDON;
    fact_count_inc[FCNT_STARTS]      = i_fact_start;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < FACT_COUNTERS; k++) begin
        fact_count_r[k] <= '0;
      end
    end else begin
      for (int k = 0; k < FACT_COUNTERS; k++) begin
        if (fact_count_inc[k]) begin
          fact_count_r[k] <= fact_count_r[k] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < COUNTERS; k++) begin
        count_r[k] <= '0;
      end
    end else begin
      for (int k = 0; k < COUNTERS; k++) begin
        if (count_inc[k]) begin
          count_r[k] <= count_r[k] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Read channel
  // ==========================================================================
  assign counter_index = 4'((ar_addr_r - REG_COUNTERS) >> 2);
  assign fact_index = FACT_INDEX_W'((ar_addr_r - REG_FACT_COUNTERS) >> 2);

  // Counter select over every index, the four past the counters read zero
  logic [31:0] count_read[16];

  for (genvar k = 0; k < 16; k++) begin : g_count_read
    if (k < COUNTERS) begin : g_counter
      assign count_read[k] = count_r[k];
    end else begin : g_pad
      assign count_read[k] = '0;
    end
  end

  assign status = {
    low_count_r,
    i_fact_running,
    i_upload_open,
    i_stale,
    i_pending,
    i_active_bank,
    i_active_host,
    i_active_valid,
    i_writer_wait,
    i_writer_err,
    i_table_err,
    i_bandmap_refused,
    i_mask_busy,
    i_bandmap_busy,
    i_ready
  };

  always_comb begin
    local_rvalid = 1'b1;
    local_rdata  = '0;
    if (ar_addr_r >= REG_COUNTERS && ar_addr_r < REG_BUSY_CYCLES) begin
      local_rdata = count_read[counter_index];
    end else if (ar_addr_r >= REG_FACT_COUNTERS && ar_addr_r < REG_FACT_STATUS) begin
      local_rdata = fact_count_r[fact_index];
    end else begin
      unique case (ar_addr_r)
        REG_ID:          local_rdata = ID_VALUE;
        REG_BUILD0:      local_rdata = BUILD0;
        REG_BUILD1:      local_rdata = BUILD1;
        REG_SLOT_CYCLES: local_rdata = SLOT_VALUE;
        REG_REC_BASE:    local_rdata = REC_VALUE;
        REG_LINE_MIN:    local_rdata = LMIN_VALUE;
        REG_CTRL:        local_rdata = 32'(ctrl_q);
        REG_CMD:         local_rdata = '0;
        REG_STATUS:      local_rdata = 32'(status);
        REG_SAT_LEVEL:   local_rdata = 32'(sat_q);
        REG_FLAG_THR_LO: local_rdata = flag_lo_q;
        REG_FLAG_THR_HI: local_rdata = 32'(flag_hi_q);
        REG_EXCL_THR_LO: local_rdata = excl_lo_q;
        REG_EXCL_THR_HI: local_rdata = 32'(excl_hi_q);
        REG_LOAD_SHIFT:  local_rdata = 32'(shift_q);
        REG_MIN_COUNT:   local_rdata = min_count_q;
        REG_RING_BASE:   local_rdata = {base_q, {BASE_LSB{1'b0}}};
        REG_RING_SIZE:   local_rdata = size_q;
        REG_RING_HEAD:   local_rdata = i_ring_head;
        REG_RING_TAIL:   local_rdata = tail_q;
        REG_IRQ_STATUS:  local_rdata = 32'(irq_status_r);
        REG_IRQ_ENABLE:  local_rdata = 32'(irq_enable_q);
        REG_BUSY_CYCLES: local_rdata = i_busy_cycles;
        REG_LINE_PERIOD: local_rdata = i_line_period;
        REG_FACT_STATUS: local_rdata = 32'({cause_r, outcome_r});
        default:         local_rvalid = 1'b0;
      endcase
    end
  end

  assign o_s_axil_arready = alive_r & (rd_state_r == RD_IDLE);
  assign o_s_axil_rvalid  = (rd_state_r == RD_RESP);
  assign o_s_axil_rdata   = rdata_r;
  assign o_s_axil_rresp   = rresp_r;
  assign rd_window        = (rd_state_r == RD_DECODE) & rd_decode.window;

  always_comb begin
    rd_state_nxt = rd_state_r;
    unique case (rd_state_r)
      RD_IDLE:   rd_state_nxt = (o_s_axil_arready && i_s_axil_arvalid) ? RD_DECODE : RD_IDLE;
      RD_DECODE: begin
        if (!rd_decode.window) begin
          rd_state_nxt = RD_RESP;
        end else if (win_grant_rd) begin
          rd_state_nxt = RD_WINDOW;
        end
      end
      RD_WINDOW: rd_state_nxt = win_done ? RD_RESP : RD_WINDOW;
      RD_RESP:   rd_state_nxt = i_s_axil_rready ? RD_IDLE : RD_RESP;
      default:   rd_state_nxt = RD_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_state_r <= RD_IDLE;
      rresp_r    <= RESP_OKAY;
      rdata_r    <= '0;
    end else begin
      rd_state_r <= rd_state_nxt;
      if (rd_state_r == RD_DECODE && !rd_decode.window) begin
        rdata_r <= (rd_decode.local_reg && local_rvalid) ? local_rdata : '0;
        rresp_r <= ((rd_decode.local_reg && local_rvalid) || rd_decode.write_only) ? RESP_OKAY : RESP_SLVERR;
      end else if (rd_state_r == RD_WINDOW && win_done) begin
        rdata_r <= win_rdata;
        rresp_r <= win_err ? RESP_SLVERR : RESP_OKAY;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_s_axil_arready && i_s_axil_arvalid) begin
      ar_addr_r <= {i_s_axil_araddr[AXIL_ADDR_W-1:2], 2'b00};
    end
  end

  // ==========================================================================
  // Unit windows
  // ==========================================================================
  // Reads take the engine first when both sides ask in the same cycle
  assign win_grant_rd = rd_window & ~win_busy;
  assign win_grant_wr = wr_window & ~win_busy & ~rd_window;
  assign win_start    = win_grant_rd | win_grant_wr;

  ino_regs_window #(
      .WINDOWS(WINDOWS),
      .TIMEOUT(TIMEOUT)
  ) u_window (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (win_start),
      .i_select(win_grant_rd ? rd_decode.select : wr_decode.select),
      .i_we    (win_grant_wr),
      .i_addr  (win_grant_rd ? rd_decode.offset : wr_decode.offset),
      .i_wdata (w_data_r),
      .o_busy  (win_busy),
      .o_done  (win_done),
      .o_err   (win_err),
      .o_rdata (win_rdata),
      .o_req   (win_req),
      .i_rsp   (win_rsp)
  );

  assign o_bandmap_req        = win_req[WIN_BANDMAP];
  assign o_mask_req           = win_req[WIN_MASK];
  assign o_coef_req           = win_req[WIN_COEF];
  assign o_diag_req           = win_req[WIN_DIAG];
  assign o_log_req            = win_req[WIN_LOG];
  assign win_rsp[WIN_BANDMAP] = i_bandmap_rsp;
  assign win_rsp[WIN_MASK]    = i_mask_rsp;
  assign win_rsp[WIN_COEF]    = i_coef_rsp;
  assign win_rsp[WIN_DIAG]    = i_diag_rsp;
  assign win_rsp[WIN_LOG]     = i_log_rsp;

  // ==========================================================================
  // Reset release
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alive_r <= 1'b0;
    end else begin
      alive_r <= 1'b1;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_bvalid_stable :
  assert property (o_s_axil_bvalid && !i_s_axil_bready |=> o_s_axil_bvalid && $stable(
      o_s_axil_bresp
  ));
  a_rvalid_stable :
  assert property (o_s_axil_rvalid && !i_s_axil_rready |=> o_s_axil_rvalid && $stable(
      o_s_axil_rdata
  ) && $stable(
      o_s_axil_rresp
  ));
  a_no_ready_in_reset :
  assert property (!alive_r |-> !o_s_axil_awready && !o_s_axil_wready && !o_s_axil_arready);
  a_one_window_side :
  assert property (!(rd_state_r == RD_WINDOW && wr_state_r == WR_WINDOW));
  a_window_done :
  assert property (win_done |-> rd_state_r == RD_WINDOW || wr_state_r == WR_WINDOW);
  a_irq_set_wins :
  assert property ((|irq_set) |=> ((irq_status_r & $past(irq_set)) == $past(irq_set)));
`endif

endmodule
