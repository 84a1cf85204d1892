// ============================================================================
// ino_pkg.sv : shared formats, latencies and derived constants
// ============================================================================

package ino_pkg;

  // ==========================================================================
  // Build limits
  // ==========================================================================
  localparam int MAX_PIXELS        = 2048;
  localparam int MAX_IN_BANDS      = 256;
  localparam int MAX_DET_BANDS     = 64;
  localparam int MAX_LANES         = 8;
  localparam int MAX_BLOCK_LINES   = 16;
  localparam int MAX_WINDOW_BLOCKS = 8;
  localparam int MAX_RING_ENTRIES  = MAX_WINDOW_BLOCKS + 2;
  localparam int MAX_SEGMENTS      = 8;
  localparam int SEGMENT_W         = 3;

  // ==========================================================================
  // Number formats
  // ==========================================================================
  localparam int SAMPLE_W      = 16;  // sensor sample container
  localparam int SAMPLE_BITS   = 14;  // significant bits of a sample
  localparam int BEAT_SAMPLES  = 4;
  localparam int BEAT_W        = SAMPLE_W * BEAT_SAMPLES;
  localparam int X_W           = 16;  // binned sample, unsigned
  localparam int MU_W          = 32;  // mean, unsigned 16.16
  localparam int MU_FRAC       = 16;
  localparam int Z_W           = 33;  // x - mu, signed 17.16
  localparam int ZM_W          = 25;  // pixel mantissa of z
  localparam int WM_W          = 24;  // W mantissa, signed
  localparam int WE_W          = 8;   // W bank exponent, signed
  localparam int MUL_W         = 25;  // score multiplier operand
  localparam int ACC_W         = 56;  // exact dot product
  localparam int YM_W          = 25;  // y mantissa, signed
  localparam int D_W           = 48;  // score d, unsigned 32.16
  localparam int D_FRAC        = 16;
  localparam int STAT_W        = 48;  // ring values
  localparam int STAT_LANES    = 4;   // values per ring word
  localparam int TIME_W        = 64;
  localparam int REC_W         = 128;
  localparam int LINE_W        = 32;  // line counter
  localparam int BLOCK_W       = 16;  // block counter
  localparam int EPOCH_W       = 4;
  localparam int PIX_W         = 11;  // pixel index in records
  localparam int SHIFT_W       = 6;   // LOAD_SHIFT

  // Transposer word: four binned samples and per-pixel status
  localparam int TP_SAT_LSB    = 64;
  localparam int TP_UNC_LSB    = 68;
  localparam int TP_MASK_LSB   = 72;
  localparam int TP_W          = 76;

  // Coefficient words
  localparam int W_WORD_W      = WM_W * 4;        // 96
  localparam int RING_WORD_W   = STAT_W * STAT_LANES;  // 192

  // Bus widths
  localparam int AXIL_ADDR_W   = 16;
  localparam int AXIL_DATA_W   = 32;
  localparam int AXI_ADDR_W    = 32;
  localparam int AXI_DATA_W    = 128;
  localparam int AXI_ID_W      = 1;

  // ==========================================================================
  // Fixed latencies (cycles)
  // ==========================================================================
  // Every read through ino_edac_ram returns corrected data this many cycles
  // after the request.
  localparam int EDAC_RD_LAT   = 2;
  // Ingest: accepted-line strobe after the last beat, and schedule cycle 0
  // after the last beat. Every transposer write of the line is done by then.
  localparam int ACC_LAT       = 2;
  localparam int INGEST_LAT    = 10;
  // Lane multipliers give the product of their inputs MUL_LAT cycles later
  localparam int MUL_LAT       = 4;
  // Score path: W word 0 reaches lane 0 this long after the slot start,
  // d leaves a lane this long after its norm phase ends, and the record tap
  // follows d by RECF_LAT. The include decision follows d by EXCL_LAT.
  localparam int LANE_BASE     = EDAC_RD_LAT + 1;
  localparam int LANE_NORM_LAT = MUL_LAT + 6;
  localparam int RECF_LAT      = 3;
  localparam int EXCL_LAT      = 2;
  // Feed: band b of slot q reaches lane 0 at q*SC + b*WPB + FEED_OUT_LAT
  localparam int FEED_OUT_LAT  = 6;
  // Scatter read-modify-write, read of word w to write of word w, plus one
  localparam int SCAT_RMW_LAT  = 6;
  // Score slot slack for the y ping-pong turnaround. The norm tail grows
  // with the multiplier, and the next pixel's hand-over must not pass it.
  localparam int SCORE_SLACK   = MUL_LAT + 2;
  // Summary record after the last lane's record of the last slot
  localparam int SUM_GAP       = 2;

  // ==========================================================================
  // Derived constants
  // ==========================================================================
  function automatic int ceil_div(input int num, input int den);
    return (num + den - 1) / den;
  endfunction

  function automatic int max2(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  // Address bits of a RAM, at least one
  function automatic int addr_bits(input int words);
    return (words > 1) ? $clog2(words) : 1;
  endfunction

  function automatic int tri_entries(input int det_bands);
    return det_bands * (det_bands + 1) / 2;
  endfunction

  function automatic int w_words(input int det_bands);
    return ceil_div(tri_entries(det_bands), 4);
  endfunction

  function automatic int ring_words(input int det_bands);
    return w_words(det_bands) + det_bands / 4;
  endfunction

  // Transposer words per band: largest over slots of the words that hold
  // a slot's pixels
  function automatic int words_per_band(input int lanes);
    int worst;
    worst = 0;
    for (int s = 0; s < 4; s++) begin
      worst = max2(worst, ceil_div(((s * lanes) % 4) + lanes, 4));
    end
    return worst;
  endfunction

  function automatic int slots_per_line(input int pixels, input int lanes);
    return ceil_div(pixels, lanes);
  endfunction

  function automatic int score_term(input int det_bands);
    return w_words(det_bands) + det_bands / 4 + SCORE_SLACK;
  endfunction

  function automatic int scatter_term(input int det_bands);
    return ring_words(det_bands) + SCAT_RMW_LAT;
  endfunction

  function automatic int transposer_term(input int det_bands, input int lanes);
    return det_bands * words_per_band(lanes) + FEED_OUT_LAT + 4;
  endfunction

  function automatic int slot_cycles(input int det_bands, input int lanes);
    return max2(score_term(det_bands),
                max2(scatter_term(det_bands), transposer_term(det_bands, lanes)));
  endfunction

  // Lane-local cycle of d, counted from the lane's slot start
  function automatic int lane_d_cycle(input int det_bands);
    return w_words(det_bands) + det_bands / 4 + LANE_NORM_LAT;
  endfunction

  // Scatter slot start, counted from the start of schedule slot ps + 2
  function automatic int scatter_offset(input int det_bands, input int lanes);
    return LANE_BASE + lane_d_cycle(det_bands) + lanes + EXCL_LAT + 2;
  endfunction

  function automatic int sched_cycles(input int pixels, input int det_bands,
                                      input int lanes);
    int sc;
    sc = slot_cycles(det_bands, lanes);
    return (slots_per_line(pixels, lanes) + 2) * sc
           + scatter_offset(det_bands, lanes) + 8;
  endfunction

  // Record tap cycle of pixel 0, counted from the line's last beat
  function automatic int rec_base(input int det_bands, input int lanes);
    return INGEST_LAT + 2 * slot_cycles(det_bands, lanes) + LANE_BASE
           + lane_d_cycle(det_bands) + RECF_LAT;
  endfunction

  // Summary record cycle, counted from the line's last beat
  function automatic int summary_cycle(input int pixels, input int det_bands,
                                       input int lanes);
    return rec_base(det_bands, lanes)
           + slot_cycles(det_bands, lanes) * (slots_per_line(pixels, lanes) - 1)
           + lanes + SUM_GAP;
  endfunction

  // Factorization budget, one run including one restart
  function automatic int factor_cycles(input int det_bands);
    return det_bands * det_bands * det_bands / 3
           + 16 * tri_entries(det_bands) + 4096;
  endfunction

  function automatic int line_min(input int pixels, input int det_bands,
                                  input int lanes);
    return max2(sched_cycles(pixels, det_bands, lanes), factor_cycles(det_bands));
  endfunction

  // Factorization run slots of a line, each FACTOR_CYCLES long from cycle 0
  function automatic int runs_per_line(input int pixels, input int det_bands,
                                       input int lanes);
    return line_min(pixels, det_bands, lanes) / factor_cycles(det_bands);
  endfunction

  // Segments: the first SLOTS mod S segments take one slot more
  function automatic int seg_slots(input int slots, input int segments,
                                   input int seg);
    return slots / segments + ((seg < slots % segments) ? 1 : 0);
  endfunction

  function automatic int seg_first_slot(input int slots, input int segments,
                                        input int seg);
    int first;
    first = 0;
    for (int s = 0; s < seg; s++) begin
      first += seg_slots(slots, segments, s);
    end
    return first;
  endfunction

  // Ring entry words: one region of RING_WORDS a segment
  function automatic int entry_words(input int det_bands, input int segments);
    return segments * ring_words(det_bands);
  endfunction

  // Region base of every segment in a ring entry, zero past the last
  // segment. Take the low ENTRY_AW bits of an element.
  localparam int MAX_ENTRY_AW = addr_bits(entry_words(MAX_DET_BANDS, MAX_SEGMENTS));

  typedef logic [MAX_SEGMENTS-1:0][MAX_ENTRY_AW-1:0] region_base_t;

  function automatic region_base_t region_bases(input int det_bands, input int segments);
    region_base_t bases;
    bases = '0;
    for (int g = 0; g < segments; g++) begin
      bases[g] = MAX_ENTRY_AW'(g * ring_words(det_bands));
    end
    return bases;
  endfunction

  function automatic int beats_per_line(input int pixels, input int in_bands);
    return in_bands * pixels / BEAT_SAMPLES;
  endfunction

  // ==========================================================================
  // Memory identifiers for the error log
  // ==========================================================================
  typedef enum logic [3:0] {
    MEM_ROWACC  = 4'd0,
    MEM_TRANSP  = 4'd1,
    MEM_RING    = 4'd2,
    MEM_WBANK   = 4'd3,
    MEM_MUBANK  = 4'd4,
    MEM_WORK    = 4'd5,
    MEM_FIFO    = 4'd6,
    MEM_BANDMAP = 4'd7,
    MEM_MASK    = 4'd8
  } mem_id_e;

  localparam int MEM_KINDS = 9;
  localparam int EVT_ADDR_W = 16;
  localparam int EVT_SYN_W  = 10;

  typedef struct packed {
    logic                  valid;
    logic                  dbl;       // uncorrectable
    logic                  lost;      // corrected, not written back
    logic                  sweep;     // found by the walker
    mem_id_e               mem;
    logic [3:0]            inst;
    logic [EVT_ADDR_W-1:0] addr;
    logic [EVT_SYN_W-1:0]  syndrome;
  } edac_evt_t;

  // ==========================================================================
  // Pixel status
  // ==========================================================================
  typedef struct packed {
    logic masked;
    logic uncorr;
    logic sat;
  } pix_status_t;

  // ==========================================================================
  // Band map entry
  // ==========================================================================
  typedef struct packed {
    logic [1:0] width_m1;   // bin width minus one
    logic [7:0] first;      // first input band
  } bandmap_entry_t;

  localparam int BANDMAP_W = 10;

  // ==========================================================================
  // Line context, sampled at the first beat and carried with the line
  // ==========================================================================
  typedef struct packed {
    logic [TIME_W-1:0] time_tag;
    logic [D_W-1:0]    flag_thr;
    logic [D_W-1:0]    excl_thr;
    logic              segmented;  // segment mode in force for the line
    logic              mode_change;  // restart line that changes the mode
    logic              restart;    // first line under a new configuration
  } line_ctx_t;

  // Sequencer view of the scheduled line
  typedef struct packed {
    line_ctx_t            line;
    logic [LINE_W-1:0]    line_num;
    logic [BLOCK_W-1:0]   block_num;
    logic [3:0]           line_in_block;
    logic                 block_first;
    logic                 block_last;
    logic [EPOCH_W-1:0]   epoch;
  } seq_ctx_t;

  // Schedule position, broadcast by the sequencer
  localparam int SLOT_W = 12;
  localparam int CYC_W  = 10;

  typedef struct packed {
    logic              run;         // inside a line schedule
    logic              line_start;  // schedule cycle 0
    logic              slot_start;  // cyc == 0
    logic [SLOT_W-1:0] slot;        // schedule slot q
    logic [CYC_W-1:0]  cyc;         // cycle within the slot
  } sched_t;

  // Segment view of the schedule, broadcast by the sequencer. The slot
  // fields hold for every cycle of schedule slot q.
  typedef struct packed {
    logic                    segmented;    // mode of the scheduled line
    logic [SEGMENT_W-1:0]    last_seg;     // highest segment in use
    logic [SEGMENT_W-1:0]    feed_seg;     // segment of pixel slot q
    logic [SEGMENT_W-1:0]    score_seg;    // segment of pixel slot q - 1
    logic [SEGMENT_W-1:0]    scat_seg;     // segment of pixel slot q - 2
    logic [MAX_SEGMENTS-1:0] feed_mask;    // feed_seg, one-hot
    logic [MAX_SEGMENTS-1:0] score_mask;   // score_seg, one-hot
    logic                    scat_first;   // q - 2 opens its segment in the line
    logic                    scat_last;    // q - 2 closes its segment in the line
    logic                    scat_odd;     // odd slots left in the block, q - 2 counted
    logic                    run_start;    // a factorization run starts
    logic [SEGMENT_W-1:0]    run_seg;      // segment of that run
    logic [MAX_SEGMENTS-1:0] seg_restart;  // with line_start, segments restarted alone
    logic [MAX_SEGMENTS-1:0] filled;       // window refilled since the last restart
  } seg_sched_t;

  // ==========================================================================
  // Records
  // ==========================================================================
  typedef enum logic [1:0] {
    REC_VOID    = 2'd0,
    REC_PIXEL   = 2'd1,
    REC_SUMMARY = 2'd2,
    REC_TARGET  = 2'd3
  } rec_type_e;

  typedef struct packed {
    logic sat;
    logic uncorr;
    logic no_stats;
    logic stale;
    logic host;
  } rec_status_t;

  typedef struct packed {
    rec_type_e         rtype;      // 127:126
    logic [13:0]       line_low;   // 125:112
    rec_status_t       status;     // 111:107
    logic [PIX_W-1:0]  pixel;      // 106:96
    logic [31:0]       score;      // 95:64, binary32
    logic [TIME_W-1:0] time_tag;   // 63:0
  } rec_pixel_t;

  typedef struct packed {
    logic no_stats;
    logic stale;
    logic host;
  } sum_status_t;

  typedef struct packed {
    rec_type_e         rtype;      // 127:126
    logic [6:0]        line_low;   // 125:119
    sum_status_t       status;     // 118:116
    logic [7:0]        dropped;    // 115:108, saturating
    logic [7:0]        window;     // 107:100
    logic [11:0]       saturated;  // 99:88
    logic [11:0]       excluded;   // 87:76
    logic [11:0]       flagged;    // 75:64
    logic [TIME_W-1:0] time_tag;   // 63:0
  } rec_summary_t;

  // ==========================================================================
  // Statistics ring entry
  // ==========================================================================
  // Pixels of one block
  localparam int RING_COUNT_W = $clog2(MAX_BLOCK_LINES * MAX_PIXELS + 1);

  typedef enum logic [1:0] {
    ENTRY_FREE     = 2'd0,
    ENTRY_ACCUM    = 2'd1,
    ENTRY_COMPLETE = 2'd2,
    ENTRY_DEAD     = 2'd3
  } ring_state_e;

  typedef struct packed {
    ring_state_e             state;
    logic [EPOCH_W-1:0]      epoch;
    logic [BLOCK_W-1:0]      block;
    logic [RING_COUNT_W-1:0] count;
  } ring_entry_t;

  // ==========================================================================
  // Internal register bus from the register file to a unit window
  // ==========================================================================
  typedef struct packed {
    logic                   req;    // one-cycle request
    logic                   we;
    logic [AXIL_ADDR_W-1:0] addr;   // byte offset inside the window
    logic [AXIL_DATA_W-1:0] wdata;
  } host_req_t;

  typedef struct packed {
    logic                   ack;    // one-cycle completion
    logic                   err;    // refused
    logic [AXIL_DATA_W-1:0] rdata;
  } host_rsp_t;

  // ==========================================================================
  // Matched-filter mode
  // ==========================================================================
  // A build with TARGETS = 0 instantiates none of the logic below.
  localparam int MAX_TARGETS  = 8;
  localparam int TARGET_W     = 3;   // target index in a record
  localparam int SIG_W        = 32;  // signature, unsigned 16.16 like mu
  localparam int VM_W         = 24;  // filter coefficient mantissa, signed
  localparam int EV_W         = 8;   // filter exponent, signed
  localparam int EV_MIN       = -48;
  localparam int EV_MAX       = 15;
  localparam int MF_PROD_W    = VM_W + X_W + 1;  // vm x x, signed
  localparam int MF_ACC_W     = MF_PROD_W + 6;   // exact sum over 64 bands
  localparam int MF_CONST_W   = 64;  // c_k, signed, |c_k| < 2^61
  localparam int MF_F_W       = 64;  // F_k = 2^16 acc_k - c_k, signed
  localparam int MF_THR_W     = 32;  // thresholds, signed 16.16
  localparam int MF_THR_FRAC  = 16;
  localparam int MF_GEN_W     = 8;   // signature generation

  typedef enum logic [1:0] {
    DETECT_RX    = 2'd0,
    DETECT_MF    = 2'd1,
    DETECT_RX_MF = 2'd2
  } detect_e;

  // Order key of f_k in the record former: class, biased exponent and the
  // fraction of |F_k| left-aligned, both inverted for a negative f_k
  localparam int MF_KEY_W     = 2 + 8 + MF_F_W - 1;

  // Matched-filter line context, sampled at the first beat. Thresholds of
  // targets from TARGETS up are zero.
  typedef struct packed {
    detect_e                              detect;
    logic [MAX_TARGETS-1:0][MF_THR_W-1:0] thr;       // MF_THRESHOLD_k
    logic [MAX_TARGETS-1:0][MF_THR_W-1:0] excl_thr;  // MF_EXCL_THRESHOLD_k
  } mf_ctx_t;

  // mu RAM data bits: mu_b and the coefficients of band b, or a constant
  function automatic int mu_data_w(input int targets);
    return (targets == 0) ? MU_W : max2(MU_W + VM_W * targets, MF_CONST_W);
  endfunction

  // mu RAM words: one a band, then one constant a target
  function automatic int mu_words(input int det_bands, input int targets);
    return det_bands + targets;
  endfunction

  // Signature table words of one copy
  function automatic int sig_words(input int det_bands, input int targets);
    return det_bands * max2(targets, 1);
  endfunction

  typedef struct packed {
    rec_type_e             rtype;      // 127:126
    logic [10:0]           line_low;   // 125:115
    logic [TARGET_W-1:0]   target;     // 114:112
    rec_status_t           status;     // 111:107
    logic [PIX_W-1:0]      pixel;      // 106:96
    logic [31:0]           score;      // 95:64, f_k as binary32
    logic [TIME_W-1:0]     time_tag;   // 63:0
  } rec_target_t;

endpackage
