// ============================================================================
// ino_regs_pkg.sv : register map, counter slots and interrupt bits
// ============================================================================

package ino_regs_pkg;

  import ino_pkg::*;
  import ino_factor_pkg::fact_outcome_e;

  // ==========================================================================
  // Register offsets
  // ==========================================================================
  localparam logic [AXIL_ADDR_W-1:0] REG_ID            = 16'h0000;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUILD0        = 16'h0004;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUILD1        = 16'h0008;
  localparam logic [AXIL_ADDR_W-1:0] REG_SLOT_CYCLES   = 16'h000C;
  localparam logic [AXIL_ADDR_W-1:0] REG_REC_BASE      = 16'h0010;
  localparam logic [AXIL_ADDR_W-1:0] REG_LINE_MIN      = 16'h0014;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUILD2        = 16'h0018;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL          = 16'h0020;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMD           = 16'h0024;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS        = 16'h0028;
  localparam logic [AXIL_ADDR_W-1:0] REG_SAT_LEVEL     = 16'h0030;
  localparam logic [AXIL_ADDR_W-1:0] REG_FLAG_THR_LO   = 16'h0034;
  localparam logic [AXIL_ADDR_W-1:0] REG_FLAG_THR_HI   = 16'h0038;
  localparam logic [AXIL_ADDR_W-1:0] REG_EXCL_THR_LO   = 16'h003C;
  localparam logic [AXIL_ADDR_W-1:0] REG_EXCL_THR_HI   = 16'h0040;
  localparam logic [AXIL_ADDR_W-1:0] REG_LOAD_SHIFT    = 16'h0044;
  localparam logic [AXIL_ADDR_W-1:0] REG_MIN_COUNT     = 16'h0048;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_BASE     = 16'h0050;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_SIZE     = 16'h0054;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_HEAD     = 16'h0058;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_TAIL     = 16'h005C;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS    = 16'h0060;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE    = 16'h0064;
  localparam logic [AXIL_ADDR_W-1:0] REG_COUNTERS      = 16'h0070;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUSY_CYCLES   = 16'h0094;
  localparam logic [AXIL_ADDR_W-1:0] REG_LINE_PERIOD   = 16'h0098;
  localparam logic [AXIL_ADDR_W-1:0] REG_FACT_COUNTERS = 16'h009C;
  localparam logic [AXIL_ADDR_W-1:0] REG_FACT_STATUS   = 16'h00BC;
  localparam logic [AXIL_ADDR_W-1:0] REG_W_EXP         = 16'h0400;
  localparam logic [AXIL_ADDR_W-1:0] REG_UPLOAD_SEG    = 16'h0404;
  localparam logic [AXIL_ADDR_W-1:0] REG_SEG_STATUS    = 16'h0500;

  // Matched-filter block, mapped when TARGETS > 0
  localparam logic [AXIL_ADDR_W-1:0] MF_BASE           = 16'h0600;
  localparam logic [AXIL_ADDR_W-1:0] MF_END            = 16'h0700;
  localparam logic [AXIL_ADDR_W-1:0] REG_SIG_STATUS    = 16'h0600;
  localparam logic [AXIL_ADDR_W-1:0] REG_TARGET_EN     = 16'h0604;
  localparam logic [AXIL_ADDR_W-1:0] REG_MF_THR        = 16'h0620;
  localparam logic [AXIL_ADDR_W-1:0] REG_MF_EXCL_THR   = 16'h0640;
  localparam logic [AXIL_ADDR_W-1:0] REG_MF_COUNTERS   = 16'h0680;

  // Window bases and ends (exclusive)
  localparam logic [AXIL_ADDR_W-1:0] LOG_BASE          = 16'h0100;
  localparam logic [AXIL_ADDR_W-1:0] LOG_END           = 16'h0400;
  localparam logic [AXIL_ADDR_W-1:0] BANDMAP_BASE      = 16'h1000;
  localparam logic [AXIL_ADDR_W-1:0] MASK_BASE         = 16'h1400;
  localparam logic [AXIL_ADDR_W-1:0] DIAG_BASE         = 16'h2000;
  localparam logic [AXIL_ADDR_W-1:0] DIAG_END          = 16'h2600;
  localparam logic [AXIL_ADDR_W-1:0] SIG_BASE          = 16'h3800;
  localparam logic [AXIL_ADDR_W-1:0] MU_BASE           = 16'h4000;
  localparam logic [AXIL_ADDR_W-1:0] W_BASE            = 16'h8000;

  // ==========================================================================
  // Unit windows
  // ==========================================================================
  localparam int WINDOWS     = 5;
  localparam int WIN_BANDMAP = 0;
  localparam int WIN_MASK    = 1;
  localparam int WIN_COEF    = 2;
  localparam int WIN_DIAG    = 3;
  localparam int WIN_LOG     = 4;
  localparam int WIN_SIG     = 5;  // TARGETS > 0 only
  localparam int MAX_WINDOWS = 6;

  // Signature table window: shadow word k x DET_BANDS + b at byte offset
  // 4 (k x DET_BANDS + b), TARGET_EN above the largest table
  localparam logic [AXIL_ADDR_W-1:0] SIG_WIN_TARGET_EN = 16'h0800;

  // ==========================================================================
  // Fields and values
  // ==========================================================================
  localparam int COUNTERS      = 9;
  localparam int FACT_COUNTERS = 8;
  localparam int FACT_INDEX_W  = $clog2(FACT_COUNTERS);
  localparam int IRQ_W         = 9;
  localparam int CMD_W         = 6;
  localparam int STATUS_W      = 16;
  localparam int CTRL_W        = 3;
  localparam int LIVE_W        = 4;
  localparam int BASE_LSB      = 4;

  // Matched-filter fields, counters per target at REG_MF_COUNTERS + 16k
  localparam int DETECT_W         = 2;
  localparam int CTRL_DETECT      = 3;
  localparam int CMD_SIG_COMMIT   = 6;
  localparam int MF_OUTCOMES      = 4;
  localparam int MF_OUTCOME_W     = $clog2(MF_OUTCOMES);
  localparam int MFCNT_DISABLED   = 0;
  localparam int MFCNT_LOW_Q      = 1;
  localparam int MFCNT_RANGE      = 2;
  localparam int MFCNT_SIG_UNCORR = 3;
  localparam logic [MF_THR_W-1:0] MF_THR_RESET = 32'h7FFF_FFFF;

  localparam logic [31:0] ID_VALUE = 32'h494E_5244;

  localparam logic [1:0] RESP_OKAY   = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Reset values
  localparam logic [SAMPLE_W-1:0] SAT_RESET    = 16'h3FFF;
  localparam logic [        15:0] THR_HI_RESET = 16'hFFFF;
  localparam logic [ SHIFT_W-1:0] SHIFT_RESET  = 6'd8;

  // ==========================================================================
  // Counter slots
  // ==========================================================================
  localparam int CNT_LINES_ACCEPTED = 0;
  localparam int CNT_LINES_SHORT    = 1;
  localparam int CNT_LINES_LONG     = 2;
  localparam int CNT_LINES_OVERRUN  = 3;
  localparam int CNT_LINES_TABLE    = 4;
  localparam int CNT_REC_DROP_FULL  = 5;
  localparam int CNT_REC_DROP_UNC   = 6;
  localparam int CNT_RECORDS        = 7;
  localparam int CNT_PIVOT_FAILS    = 8;

  // Factorization counter slots, from REG_FACT_COUNTERS
  localparam int FCNT_ABORTS      = 0;
  localparam int FCNT_LOW_COUNTS  = 1;
  localparam int FCNT_RUNS        = 2;
  localparam int FCNT_RANGE_FAILS = 3;
  localparam int FCNT_DISCARDS    = 4;
  localparam int FCNT_STOPS       = 5;
  localparam int FCNT_ABANDONS    = 6;
  localparam int FCNT_STARTS      = 7;

  // ==========================================================================
  // Interrupt bits
  // ==========================================================================
  localparam int IRQ_LINE_DONE  = 0;
  localparam int IRQ_LINE_DROP  = 1;
  localparam int IRQ_UNCORR     = 2;
  localparam int IRQ_WRITER_ERR = 3;
  localparam int IRQ_PIVOT      = 4;
  localparam int IRQ_REC_DROP   = 5;
  localparam int IRQ_REFUSED    = 6;
  localparam int IRQ_TABLE_ERR  = 7;
  localparam int IRQ_LOW_COUNT  = 8;

  // ==========================================================================
  // Register fields
  // ==========================================================================
  localparam int CTRL_ENABLE    = 0;
  localparam int CTRL_HOST_MODE = 1;
  localparam int CTRL_SEGMENTED = 2;

  // ==========================================================================
  // Channel states and decoded access
  // ==========================================================================
  // Address of a 32-bit register word
  localparam int WORD_ADDR_W = AXIL_ADDR_W - 2;
  localparam int STATE_W     = 2;

  typedef enum logic [STATE_W-1:0] {
    WR_IDLE,
    WR_DECODE,
    WR_WINDOW,
    WR_RESP
  } wr_state_e;

  typedef enum logic [STATE_W-1:0] {
    RD_IDLE,
    RD_DECODE,
    RD_WINDOW,
    RD_RESP
  } rd_state_e;

  // SEG_STATUS_g, low half of the word
  typedef struct packed {
    fact_outcome_e     outcome;      // last run of the segment
    logic [LIVE_W-1:0] live_blocks;
    logic [1:0]        reserved;
    logic              filled;
    logic              bank;
    logic              pending;
    logic              stale;
    logic              host;
    logic              valid;
  } seg_status_t;

  // SEG_STATUS_g, high half of the word, zero when TARGETS = 0
  typedef struct packed {
    logic [MF_GEN_W-1:0]    generation;  // signatures of the active half
    logic [MAX_TARGETS-1:0] targets;     // target mask of the active half
  } seg_mf_status_t;

  typedef struct packed {
    logic                   local_reg;   // handled in the register file
    logic                   window;      // forwarded to a unit
    logic                   write_only;  // reads as zero
    logic [MAX_WINDOWS-1:0] select;
    logic [AXIL_ADDR_W-1:0] offset;      // offset inside the window
  } decode_t;

endpackage
