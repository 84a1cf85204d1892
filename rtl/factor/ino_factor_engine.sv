// ============================================================================
// ino_factor_engine.sv : factorization run control and shared resources
// ============================================================================

module ino_factor_engine
  import ino_pkg::*;
  import ino_factor_pkg::*;
#(
    parameter  int DET_BANDS     = 64,
    parameter  int WINDOW_BLOCKS = 8,
    parameter  int SEGMENTS      = 4,
    localparam int RING_AW       = $clog2(ring_words(DET_BANDS)),
    localparam int W_AW          = $clog2(w_words(DET_BANDS))
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input sched_t     i_sched,
    input seq_ctx_t   i_ctx,
    input seg_sched_t i_seg,

    // Configuration and bank state
    input logic [     SHIFT_W-1:0] i_load_shift,
    input logic [            31:0] i_min_count,
    input logic                    i_host_mode,
    input logic [MAX_SEGMENTS-1:0] i_seg_pending,
    input logic                    i_upload_open,

    // Ring window
    output logic                                    o_win_start,
    output logic                                    o_win_rd,
    output logic [          RING_AW-1:0]            o_win_addr,
    input  logic                                    i_win_valid,
    input  logic [       STAT_LANES-1:0][WIN_W-1:0] i_win_data,
    input  logic                                    i_win_err,
    input  logic [                 31:0]            i_win_count,
    input  logic [MAX_WINDOW_BLOCKS-1:0]            i_win_mask,

    // Coefficient bank
    output logic                         o_fact_wr,
    output logic [             W_AW-1:0] o_fact_w_addr,
    output logic [         W_WORD_W-1:0] o_fact_w_data,
    output logic                         o_fact_mu_wr,
    output logic [                  5:0] o_fact_mu_addr,
    output logic [             MU_W-1:0] o_fact_mu_data,
    output logic                         o_fact_done,
    output logic [             WE_W-1:0] o_fact_exp,
    output logic [MAX_WINDOW_BLOCKS-1:0] o_fact_window,
    output logic                         o_fact_fail,

    // Outcomes and status
    output logic          [SEGMENT_W-1:0] o_run_seg,
    output logic                          o_restart_req,
    output logic                          o_seg_restart_req,
    output logic                          o_running,
    output fact_outcome_e                 o_outcome,
    output logic          [  CAUSE_W-1:0] o_fact_cause,
    output edac_evt_t                     o_evt
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int WORK_WORDS = work_words(DET_BANDS);
  localparam int WORK_AW = $clog2(WORK_WORDS);
  localparam int CACHE_WORDS = 64;
  localparam int CACHE_AW = $clog2(CACHE_WORDS);

  // Step units
  localparam int UNITS = 4;
  localparam int UNIT_FORM = 0;
  localparam int UNIT_CHOL = 1;
  localparam int UNIT_INV = 2;
  localparam int UNIT_OUT = 3;

  // Fixed cycles of a run besides the steps: run start to the first form
  // start, one cycle between consecutive steps (four of them with the
  // restarted pass), and the out unit's o_done to o_fact_done
  localparam int START_CYCLES = 2;
  localparam int STEP_GAP = 1;
  localparam int END_CYCLES = 1;
  localparam int RUN_OVERHEAD = START_CYCLES + 4 * STEP_GAP + END_CYCLES;
  localparam int PASS_CYCLES = fact_pass_cycles(DET_BANDS);
  localparam int CHOL_CYCLES = fact_chol_cycles(DET_BANDS);
  localparam int INV_CYCLES = fact_inv_cycles(DET_BANDS);
  localparam int OUT_CYCLES = fact_out_cycles(DET_BANDS);
  localparam int RUN_CYCLES = 2 * PASS_CYCLES + CHOL_CYCLES + INV_CYCLES + OUT_CYCLES
                              + RUN_OVERHEAD;
  localparam int FACTOR_CYCLES = factor_cycles(DET_BANDS);

  localparam logic signed [G_W-1:0] G_MAX = {1'b0, {(G_W - 1) {1'b1}}};

  typedef enum logic [2:0] {
    STEP_IDLE = 3'd0,
    STEP_SNAP = 3'd1,  // ring snapshot settles
    STEP_FORM = 3'd2,
    STEP_CHOL = 3'd3,
    STEP_INV  = 3'd4,
    STEP_OUT  = 3'd5
  } step_e;

  typedef struct packed {
    step_e              step;
    logic               second_pass;  // steps 1 and 2 were restarted
    logic [UNITS-1:0]   start;        // unit start pulses
    logic               done;         // bank written
    logic               low_count;    // low window count
    logic               pivot_fail;   // pivot or range failure
    logic               aborted;      // uncorrectable word
    logic               stopped;      // HOST_MODE or an upload in step 5
    fact_outcome_e      outcome;      // in the first idle cycle
    logic [CAUSE_W-1:0] cause;        // of a discard
  } run_t;

  typedef struct packed {
    logic                 segmented;
    logic [SEGMENT_W-1:0] seg;
  } run_tag_t;

  // ==========================================================================
  // Run state (TMR)
  // ==========================================================================
  run_t     run_r;
  run_t     run_nxt;
  run_tag_t tag_r;
  run_tag_t tag_nxt;
  logic     run_start;

  ino_tmr_reg #(
      .WIDTH      ($bits(run_t)),
      .RESET_VALUE('0)
  ) u_run_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (run_nxt),
      .o_q    (run_r)
  );

  // Segment and mode of the current or last run
  assign tag_nxt.segmented = i_seg.segmented;
  assign tag_nxt.seg       = i_seg.run_seg;

  ino_tmr_reg #(
      .WIDTH      ($bits(run_tag_t)),
      .RESET_VALUE('0)
  ) u_tag_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (run_start),
      .i_d    (tag_nxt),
      .o_q    (tag_r)
  );

  // ==========================================================================
  // Unit outputs
  // ==========================================================================
  logic        [            UNITS-1:0]               unit_done;
  logic        [            UNITS-1:0][  FMUL_W-1:0] unit_mul_a;
  logic        [            UNITS-1:0][  FMUL_W-1:0] unit_mul_b;
  logic        [            UNITS-1:0]               unit_ram_req;
  logic        [            UNITS-1:0]               unit_ram_we;
  logic        [            UNITS-1:0][ WORK_AW-1:0] unit_ram_addr;
  logic        [            UNITS-1:0][  WORK_W-1:0] unit_ram_wdata;
  logic        [            UNITS-1:0]               unit_cache_we;
  logic        [            UNITS-1:0][CACHE_AW-1:0] unit_cache_widx;
  logic        [            UNITS-1:0][  WORK_W-1:0] unit_cache_wdata;
  logic        [            UNITS-1:0][CACHE_AW-1:0] unit_cache_ridx;

  logic                                              form_low;
  logic                                              form_pass_bad;
  logic        [                 31:0]               form_n;
  logic signed [           FEXP_W-1:0]               form_e;
  logic        [MAX_WINDOW_BLOCKS-1:0]               form_mask;
  logic                                              chol_fail;
  logic                                              chol_range;
  logic                                              chol_g_we;
  logic        [                  5:0]               chol_g_idx;
  logic signed [              G_W-1:0]               chol_g_data;
  logic                                              inv_fail;
  logic        [           WORK_W-1:0]               inv_max;
  logic signed [             WE_W-1:0]               out_exp;
  logic                                              out_fact_wr;
  logic        [             W_AW-1:0]               out_fact_w_addr;
  logic        [         W_WORD_W-1:0]               out_fact_w_data;
  logic                                              out_fact_mu_wr;
  logic        [                  5:0]               out_fact_mu_addr;
  logic        [             MU_W-1:0]               out_fact_mu_data;

  // ==========================================================================
  // Shared resources, OR of the unit outputs
  // ==========================================================================
  // Every unit drives zeros while it is idle, and only the unit of the
  // current step is busy.
  logic signed [           FMUL_W-1:0]               mul_a;
  logic signed [           FMUL_W-1:0]               mul_b;
  logic signed [          FPROD_W-1:0]               mul_p;
  logic                                              ram_req;
  logic                                              ram_we;
  logic        [          WORK_AW-1:0]               ram_addr;
  logic        [           WORK_W-1:0]               ram_wdata;
  logic                                              ram_rvalid;
  logic        [           WORK_W-1:0]               ram_rdata;
  logic        [                  0:0]               ram_rerr;
  edac_evt_t   [                  0:0]               ram_evt;
  logic                                              cache_we;
  logic        [         CACHE_AW-1:0]               cache_widx;
  logic        [           WORK_W-1:0]               cache_wdata;
  logic        [         CACHE_AW-1:0]               cache_ridx;
  logic        [           WORK_W-1:0]               cache_rdata_r;

  always_comb begin
    mul_a       = '0;
    mul_b       = '0;
    ram_req     = 1'b0;
    ram_we      = 1'b0;
    ram_addr    = '0;
    ram_wdata   = '0;
    cache_we    = 1'b0;
    cache_widx  = '0;
    cache_wdata = '0;
    cache_ridx  = '0;
    for (int u = 0; u < UNITS; u++) begin
      mul_a |= unit_mul_a[u];
      mul_b |= unit_mul_b[u];
      ram_req |= unit_ram_req[u];
      ram_we |= unit_ram_we[u];
      ram_addr |= unit_ram_addr[u];
      ram_wdata |= unit_ram_wdata[u];
      cache_we |= unit_cache_we[u];
      cache_widx |= unit_cache_widx[u];
      cache_wdata |= unit_cache_wdata[u];
      cache_ridx |= unit_cache_ridx[u];
    end
  end

  // ==========================================================================
  // Run start and abandon
  // ==========================================================================
  logic               restart_line;
  logic               running;
  logic               abandon;
  logic               ram_error;
  logic               unit_abort;
  logic               discard;
  logic [CAUSE_W-1:0] discard_cause;
  logic               out_abort;

  // The pending flag is picked by the latched segment, a registered select
  // that settles long before step 4 ends
  always_comb begin
    discard_cause                = '0;
    discard_cause[CAUSE_HOST]    = i_host_mode;
    discard_cause[CAUSE_UPLOAD]  = i_upload_open;
    discard_cause[CAUSE_PENDING] = i_seg_pending[tag_r.seg];
  end

  // The running flag is registered from the next step, so that the run
  // start, which fans out to the ring, the banks and the sequencer, does not
  // wait for the step decode behind the voter. It equals run_r.step !=
  // STEP_IDLE in every cycle.
  ino_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE('0)
  ) u_running_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (run_nxt.step != STEP_IDLE),
      .o_q    (running)
  );

  // The sequencer decides when a segment is filled, and a request that
  // comes while a run is in progress is ignored
  always_comb begin
    restart_line = i_sched.line_start & i_ctx.line.restart;
    run_start    = i_seg.run_start & ~running;
    abandon      = restart_line & running;
    ram_error    = running & ram_rvalid & ram_rerr[0] & ~run_r.stopped;
    unit_abort   = abandon | ram_error;
    discard      = |discard_cause;
    out_abort    = unit_abort | run_r.stopped;
  end

  assign o_win_start = run_start;

  // The ring needs the segment in the snapshot cycle, so the start cycle
  // bypasses the latch
  assign o_run_seg   = run_start ? i_seg.run_seg : tag_r.seg;

  // ==========================================================================
  // Step sequence
  // ==========================================================================
  logic form_done;
  logic chol_done;
  logic inv_done;
  logic out_done;

  assign form_done = unit_done[UNIT_FORM] & (run_r.step == STEP_FORM);
  assign chol_done = unit_done[UNIT_CHOL] & (run_r.step == STEP_CHOL);
  assign inv_done  = unit_done[UNIT_INV] & (run_r.step == STEP_INV);
  assign out_done  = unit_done[UNIT_OUT] & (run_r.step == STEP_OUT);

  always_comb begin
    run_nxt            = run_r;
    run_nxt.start      = '0;
    run_nxt.done       = 1'b0;
    run_nxt.low_count  = 1'b0;
    run_nxt.pivot_fail = 1'b0;
    run_nxt.aborted    = 1'b0;
    run_nxt.stopped    = 1'b0;
    run_nxt.outcome    = OUTCOME_NONE;
    run_nxt.cause      = '0;

    unique case (run_r.step)
      STEP_IDLE: begin
        if (run_start) begin
          run_nxt.step        = STEP_SNAP;
          run_nxt.second_pass = 1'b0;
        end
      end

      STEP_SNAP: begin
        run_nxt.step             = STEP_FORM;
        run_nxt.start[UNIT_FORM] = 1'b1;
      end

      // Collect and form, restarted once after a ring error
      STEP_FORM: begin
        if (form_low) begin
          run_nxt.step = STEP_IDLE;
          run_nxt.low_count = 1'b1;
          run_nxt.outcome = OUTCOME_LOW;
        end else if (form_done && !form_pass_bad) begin
          run_nxt.step             = STEP_CHOL;
          run_nxt.start[UNIT_CHOL] = 1'b1;
        end else if (form_done && !run_r.second_pass) begin
          run_nxt.second_pass      = 1'b1;
          run_nxt.start[UNIT_FORM] = 1'b1;
        end else if (form_done) begin
          run_nxt.step = STEP_IDLE;
          run_nxt.aborted = 1'b1;
          run_nxt.outcome = OUTCOME_ABORT;
        end
      end

      STEP_CHOL: begin
        if (chol_fail) begin
          run_nxt.step = STEP_IDLE;
          run_nxt.pivot_fail = 1'b1;
          run_nxt.outcome = chol_range ? OUTCOME_RANGE : OUTCOME_PIVOT;
        end else if (chol_done) begin
          run_nxt.step            = STEP_INV;
          run_nxt.start[UNIT_INV] = 1'b1;
        end
      end

      // The output step is skipped when its bank is not free to take the
      // result
      STEP_INV: begin
        if (inv_fail) begin
          run_nxt.step = STEP_IDLE;
          run_nxt.pivot_fail = 1'b1;
          run_nxt.outcome = OUTCOME_RANGE;
        end else if (inv_done && discard) begin
          run_nxt.step = STEP_IDLE;
          run_nxt.outcome = OUTCOME_DISCARD;
          run_nxt.cause = discard_cause;
        end else if (inv_done) begin
          run_nxt.step            = STEP_OUT;
          run_nxt.start[UNIT_OUT] = 1'b1;
        end
      end

      // The host may take the inactive bank in any cycle of step 5. The
      // request is registered and ends the run in the next cycle, which
      // drops that cycle's bank writes and a run end.
      STEP_OUT: begin
        if (run_r.stopped) begin
          run_nxt.step = STEP_IDLE;
          run_nxt.outcome = OUTCOME_STOP;
        end else begin
          if (out_done) begin
            run_nxt.step = STEP_IDLE;
            run_nxt.done = 1'b1;
            run_nxt.outcome = OUTCOME_GOOD;
          end
          if (i_host_mode || i_upload_open) begin
            run_nxt.stopped = 1'b1;
            if (out_done) begin
              run_nxt.outcome = OUTCOME_STOP;
            end
          end
        end
      end

      default: begin
        run_nxt.step = STEP_IDLE;
      end
    endcase

    // Ends forced by the engine take precedence over every unit event
    if (ram_error) begin
      run_nxt         = '0;
      run_nxt.aborted = 1'b1;
      run_nxt.outcome = OUTCOME_ABORT;
    end
    if (abandon) begin
      run_nxt         = '0;
      run_nxt.outcome = OUTCOME_ABANDON;
    end
  end

  assign o_running = running;
  assign o_fact_done = run_r.done & ~run_r.stopped;
  assign o_fact_fail = run_r.pivot_fail | run_r.aborted;
  assign o_restart_req = run_r.low_count & ~tag_r.segmented;
  assign o_seg_restart_req = run_r.low_count & tag_r.segmented;

  // The bank ignores a run end while HOST_MODE is set, so the run counts as
  // stopped in step 5
  assign o_outcome = ((run_r.outcome == OUTCOME_GOOD) && i_host_mode) ? OUTCOME_STOP
                                                                      : run_r.outcome;
  assign o_fact_cause = run_r.cause;

  // ==========================================================================
  // Run values
  // ==========================================================================
  logic        [          SHIFT_W-1:0] load_shift_r;
  logic        [                 31:0] min_count_r;
  logic        [                 31:0] n_r;
  logic signed [           FEXP_W-1:0] e_r;
  logic        [MAX_WINDOW_BLOCKS-1:0] mask_r;
  logic        [           WORK_W-1:0] max_r;
  logic        [             WE_W-1:0] exp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_shift_r <= '0;
      n_r          <= '0;
      e_r          <= '0;
      mask_r       <= '0;
      max_r        <= '0;
      exp_r        <= '0;
    end else begin
      if (run_start) begin
        load_shift_r <= i_load_shift;
      end
      if (form_done && !form_pass_bad) begin
        n_r    <= form_n;
        e_r    <= form_e;
        mask_r <= form_mask;
      end
      if (inv_done) begin
        max_r <= inv_max;
      end
      if (out_done) begin
        exp_r <= out_exp;
      end
    end
  end

  assign o_fact_exp    = exp_r;
  assign o_fact_window = mask_r;

  // MIN_COUNT copy (TMR). One upset here could end the run as a false low
  // count, which restarts the statistics.
  ino_tmr_reg #(
      .WIDTH      ($bits(min_count_r)),
      .RESET_VALUE('0)
  ) u_min_count_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (run_start),
      .i_d    (i_min_count),
      .o_q    (min_count_r)
  );

  // ==========================================================================
  // Column exponents
  // ==========================================================================
  // gmin follows the writes, so it is final in the cycle after the last
  // one and ready when the inversion starts
  logic signed [          G_W-1:0]          g_r       [DET_BANDS];
  logic        [MAX_DET_BANDS-1:0][G_W-1:0] g_array;
  logic signed [          G_W-1:0]          gmin_r;
  logic signed [          G_W-1:0]          gmin_base;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < DET_BANDS; j++) begin
      if (chol_g_we && (int'(chol_g_idx) == j)) begin
        g_r[j] <= chol_g_data;
      end
    end
  end

  always_comb begin
    g_array = '0;
    for (int j = 0; j < DET_BANDS; j++) begin
      g_array[j] = g_r[j];
    end
  end

  assign gmin_base = run_r.start[UNIT_CHOL] ? G_MAX : gmin_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gmin_r <= G_MAX;
    end else if (chol_g_we && (chol_g_data < gmin_base)) begin
      gmin_r <= chol_g_data;
    end else begin
      gmin_r <= gmin_base;
    end
  end

  // ==========================================================================
  // Row cache
  // ==========================================================================
  logic [WORK_W-1:0] cache_r[CACHE_WORDS];

  always_ff @(posedge i_clk) begin
    if (cache_we) begin
      cache_r[cache_widx] <= cache_wdata;
    end
    cache_rdata_r <= cache_r[cache_ridx];
  end

  // ==========================================================================
  // Work RAM
  // ==========================================================================
  // Corrections are written back in cycles without a unit request
  ino_edac_ram #(
      .WORDS     (WORK_WORDS),
      .DATA_W    (WORK_W),
      .MEM       (MEM_WORK),
      .INST      (0),
      .WRITE_BACK(1),
      .SWEEP     (0),
      .SPLIT     (1)
  ) u_work_ram (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req       (ram_req),
      .i_we        (ram_we),
      .i_addr      (ram_addr),
      .i_wdata     (ram_wdata),
      .i_free      (~ram_req),
      .i_sweep_en  (1'b1),
      .i_sweep_last(WORK_AW'(WORK_WORDS - 1)),
      .o_rvalid    (ram_rvalid),
      .o_rdata     (ram_rdata),
      .o_rerr      (ram_rerr),
      .o_evt       (ram_evt),
      .o_sweep_dbl ()
  );

  assign o_evt = ram_evt[0];

  // ==========================================================================
  // Shared multiplier
  // ==========================================================================
  ino_factor_mul u_mul (
      .i_clk(i_clk),
      .i_a  (mul_a),
      .i_b  (mul_b),
      .o_p  (mul_p)
  );

  // ==========================================================================
  // Step 1 and 2: collect, form and mean
  // ==========================================================================
  ino_factor_form #(
      .DET_BANDS(DET_BANDS)
  ) u_form (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (run_r.start[UNIT_FORM]),
      .i_abort      (unit_abort),
      .o_done       (unit_done[UNIT_FORM]),
      .o_mul_a      (unit_mul_a[UNIT_FORM]),
      .o_mul_b      (unit_mul_b[UNIT_FORM]),
      .i_mul_p      (mul_p),
      .o_ram_req    (unit_ram_req[UNIT_FORM]),
      .o_ram_we     (unit_ram_we[UNIT_FORM]),
      .o_ram_addr   (unit_ram_addr[UNIT_FORM]),
      .o_ram_wdata  (unit_ram_wdata[UNIT_FORM]),
      .i_ram_rvalid (ram_rvalid),
      .i_ram_rdata  (ram_rdata),
      .o_cache_we   (unit_cache_we[UNIT_FORM]),
      .o_cache_widx (unit_cache_widx[UNIT_FORM]),
      .o_cache_wdata(unit_cache_wdata[UNIT_FORM]),
      .o_cache_ridx (unit_cache_ridx[UNIT_FORM]),
      .i_cache_rdata(cache_rdata_r),
      .i_load_shift (load_shift_r),
      .i_min_count  (min_count_r),
      .o_win_rd     (o_win_rd),
      .o_win_addr   (o_win_addr),
      .i_win_valid  (i_win_valid),
      .i_win_data   (i_win_data),
      .i_win_err    (i_win_err),
      .i_win_count  (i_win_count),
      .i_win_mask   (i_win_mask),
      .o_low_count  (form_low),
      .o_pass_bad   (form_pass_bad),
      .o_n          (form_n),
      .o_e          (form_e),
      .o_mask       (form_mask)
  );

  // ==========================================================================
  // Step 3: Cholesky
  // ==========================================================================
  ino_factor_chol #(
      .DET_BANDS(DET_BANDS)
  ) u_chol (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (run_r.start[UNIT_CHOL]),
      .i_abort      (unit_abort),
      .o_done       (unit_done[UNIT_CHOL]),
      .o_mul_a      (unit_mul_a[UNIT_CHOL]),
      .o_mul_b      (unit_mul_b[UNIT_CHOL]),
      .i_mul_p      (mul_p),
      .o_ram_req    (unit_ram_req[UNIT_CHOL]),
      .o_ram_we     (unit_ram_we[UNIT_CHOL]),
      .o_ram_addr   (unit_ram_addr[UNIT_CHOL]),
      .o_ram_wdata  (unit_ram_wdata[UNIT_CHOL]),
      .i_ram_rvalid (ram_rvalid),
      .i_ram_rdata  (ram_rdata),
      .o_cache_we   (unit_cache_we[UNIT_CHOL]),
      .o_cache_widx (unit_cache_widx[UNIT_CHOL]),
      .o_cache_wdata(unit_cache_wdata[UNIT_CHOL]),
      .o_cache_ridx (unit_cache_ridx[UNIT_CHOL]),
      .i_cache_rdata(cache_rdata_r),
      .o_fail       (chol_fail),
      .o_range      (chol_range),
      .o_g_we       (chol_g_we),
      .o_g_idx      (chol_g_idx),
      .o_g_data     (chol_g_data)
  );

  // ==========================================================================
  // Step 4: inversion
  // ==========================================================================
  ino_factor_inv #(
      .DET_BANDS(DET_BANDS)
  ) u_inv (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (run_r.start[UNIT_INV]),
      .i_abort      (unit_abort),
      .o_done       (unit_done[UNIT_INV]),
      .o_mul_a      (unit_mul_a[UNIT_INV]),
      .o_mul_b      (unit_mul_b[UNIT_INV]),
      .i_mul_p      (mul_p),
      .o_ram_req    (unit_ram_req[UNIT_INV]),
      .o_ram_we     (unit_ram_we[UNIT_INV]),
      .o_ram_addr   (unit_ram_addr[UNIT_INV]),
      .o_ram_wdata  (unit_ram_wdata[UNIT_INV]),
      .i_ram_rvalid (ram_rvalid),
      .i_ram_rdata  (ram_rdata),
      .o_cache_we   (unit_cache_we[UNIT_INV]),
      .o_cache_widx (unit_cache_widx[UNIT_INV]),
      .o_cache_wdata(unit_cache_wdata[UNIT_INV]),
      .o_cache_ridx (unit_cache_ridx[UNIT_INV]),
      .i_cache_rdata(cache_rdata_r),
      .i_g          (g_array),
      .i_gmin       (gmin_r),
      .o_fail       (inv_fail),
      .o_max        (inv_max)
  );

  // ==========================================================================
  // Step 5: output
  // ==========================================================================
  // Bank writes are dropped in the cycle of the stop, since the out unit's
  // own registers only clear in the next one. They are also passed in step 5
  // alone, because the out unit's write flags are plain and one upset
  // between runs would open the inactive half and drop its pending result.
  logic out_write_en;

  assign out_write_en   = (run_r.step == STEP_OUT) & ~run_r.stopped;
  assign o_fact_wr      = out_fact_wr & out_write_en;
  assign o_fact_w_addr  = out_fact_w_addr;
  assign o_fact_w_data  = out_fact_w_data;
  assign o_fact_mu_wr   = out_fact_mu_wr & out_write_en;
  assign o_fact_mu_addr = out_fact_mu_addr;
  assign o_fact_mu_data = out_fact_mu_data;

  ino_factor_out #(
      .DET_BANDS(DET_BANDS)
  ) u_out (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (run_r.start[UNIT_OUT]),
      .i_abort       (out_abort),
      .o_done        (unit_done[UNIT_OUT]),
      .o_mul_a       (unit_mul_a[UNIT_OUT]),
      .o_mul_b       (unit_mul_b[UNIT_OUT]),
      .i_mul_p       (mul_p),
      .o_ram_req     (unit_ram_req[UNIT_OUT]),
      .o_ram_we      (unit_ram_we[UNIT_OUT]),
      .o_ram_addr    (unit_ram_addr[UNIT_OUT]),
      .o_ram_wdata   (unit_ram_wdata[UNIT_OUT]),
      .i_ram_rvalid  (ram_rvalid),
      .i_ram_rdata   (ram_rdata),
      .o_cache_we    (unit_cache_we[UNIT_OUT]),
      .o_cache_widx  (unit_cache_widx[UNIT_OUT]),
      .o_cache_wdata (unit_cache_wdata[UNIT_OUT]),
      .o_cache_ridx  (unit_cache_ridx[UNIT_OUT]),
      .i_cache_rdata (cache_rdata_r),
      .i_n           (n_r),
      .i_e           (e_r),
      .i_gmin        (gmin_r),
      .i_g           (g_array),
      .i_max         (max_r),
      .o_fact_wr     (out_fact_wr),
      .o_fact_w_addr (out_fact_w_addr),
      .o_fact_w_data (out_fact_w_data),
      .o_fact_mu_wr  (out_fact_mu_wr),
      .o_fact_mu_addr(out_fact_mu_addr),
      .o_fact_mu_data(out_fact_mu_data),
      .o_exp         (out_exp)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (RUN_CYCLES > FACTOR_CYCLES) begin : g_budget_check
    $error(
        "ino_factor_engine: a run takes %0d cycles, FACTOR_CYCLES is %0d", RUN_CYCLES, FACTOR_CYCLES
    );
  end

  if (WINDOW_BLOCKS < 2 || WINDOW_BLOCKS > MAX_WINDOW_BLOCKS) begin : g_window_check
    $error("ino_factor_engine: WINDOW_BLOCKS %0d out of range", WINDOW_BLOCKS);
  end

  if (SEGMENTS < 1 || SEGMENTS > MAX_SEGMENTS) begin : g_segments_check
    $error("ino_factor_engine: SEGMENTS %0d out of range", SEGMENTS);
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Cycles since the run start, which is cycle 0
  int unsigned run_age;
  logic [MAX_DET_BANDS-1:0] g_written;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_age   <= 0;
      g_written <= '0;
    end else begin
      run_age <= run_start ? 1 : (running ? run_age + 1 : 0);
      if (run_r.start[UNIT_CHOL]) begin
        g_written <= '0;
      end
      if (chol_g_we) begin
        g_written[chol_g_idx] <= 1'b1;
      end
    end
  end

  // The outcome pulse is the cycle after the last running cycle
  a_run_length :
  assert property (running |-> run_age < FACTOR_CYCLES)
  else $error("run longer than %0d cycles", FACTOR_CYCLES);

  logic block_start;

  assign block_start = i_sched.line_start & i_ctx.block_first;

  a_no_block_start_in_run :
  assert property (running && block_start |-> i_ctx.line.restart)
  else $error("block start while a run is in progress");

  // Run requests from the sequencer
  a_start_segment_used :
  assert property (i_seg.run_start |-> int'(i_seg.run_seg) < SEGMENTS)
  else $error("run requested for segment %0d of %0d", i_seg.run_seg, SEGMENTS);

  a_start_global_segment :
  assert property (i_seg.run_start && !i_seg.segmented |-> i_seg.run_seg == '0);

  a_start_not_on_restart_line :
  assert property (i_seg.run_start |-> !i_ctx.line.restart)
  else $error("run requested in a restart line");

  // Run segment and mode
  a_run_seg_held :
  assert property (i_rst_n ##1 !run_start |-> $stable(o_run_seg));

  a_run_seg_used :
  assert property (int'(o_run_seg) < SEGMENTS);

  a_outcome_not_at_start :
  assert property (run_r.outcome != OUTCOME_NONE |-> !run_start)
  else $error("run start in the outcome cycle of the previous run");

  a_one_restart_kind :
  assert property ((o_restart_req || o_seg_restart_req)
                   |-> (o_restart_req != o_seg_restart_req) && o_outcome == OUTCOME_LOW);

  a_seg_restart_in_mode :
  assert property (o_seg_restart_req |-> tag_r.segmented);

  a_bank_write_in_output :
  assert property ((o_fact_wr || o_fact_mu_wr) |-> run_r.step == STEP_OUT)
  else $error("bank write outside the output step");

  a_step_valid :
  assert property (run_r.step inside {STEP_IDLE, STEP_SNAP, STEP_FORM, STEP_CHOL, STEP_INV,
                                      STEP_OUT});

  a_one_outcome :
  assert property ($onehot0({run_r.done, run_r.low_count, run_r.pivot_fail, run_r.aborted}));

  assert property (running == (run_r.step != STEP_IDLE));

  // Every run ends with exactly one outcome, in its first idle cycle
  a_outcome_at_end :
  assert property (i_rst_n && running ##1 !running |-> run_r.outcome != OUTCOME_NONE);

  a_outcome_idle :
  assert property (i_rst_n ##1 (run_r.outcome != OUTCOME_NONE) |-> !running && $past(running));

  a_outcome_flags :
  assert property (run_r.low_count == (run_r.outcome == OUTCOME_LOW)
                   && run_r.aborted == (run_r.outcome == OUTCOME_ABORT)
                   && run_r.pivot_fail == (run_r.outcome inside {OUTCOME_PIVOT, OUTCOME_RANGE})
                   && (run_r.done && !run_r.stopped) == (run_r.outcome == OUTCOME_GOOD));

  a_cause_with_discard :
  assert property ((run_r.outcome == OUTCOME_DISCARD) == (run_r.cause != '0));

  a_done_after_output :
  assert property (i_rst_n ##1 o_fact_done |-> $past(out_done));

  a_no_write_after_stop :
  assert property (i_rst_n && run_r.stopped |-> !o_fact_wr && !o_fact_mu_wr && !o_fact_done
                   && o_outcome != OUTCOME_GOOD ##1 !o_fact_wr && !o_fact_mu_wr && !o_fact_done
                   && o_outcome != OUTCOME_GOOD && !o_fact_fail);

  a_one_ram_owner :
  assert property ($onehot0(unit_ram_req));

  a_g_written_once :
  assert property (chol_g_we |-> int'(chol_g_idx) < DET_BANDS && !g_written[chol_g_idx])
  else $error("column exponent %0d written twice", chol_g_idx);

  a_g_complete :
  assert property (run_r.start[UNIT_INV] |-> &g_written[DET_BANDS-1:0]);

  // A unit is quiet outside its own step
  step_e unit_step[UNITS];

  assign unit_step[UNIT_FORM] = STEP_FORM;
  assign unit_step[UNIT_CHOL] = STEP_CHOL;
  assign unit_step[UNIT_INV]  = STEP_INV;
  assign unit_step[UNIT_OUT]  = STEP_OUT;

  for (genvar u = 0; u < UNITS; u++) begin : g_quiet
    a_unit_quiet :
    assert property (run_r.step != unit_step[u] |-> !unit_done[u] && !unit_ram_req[u]
                     && !unit_ram_we[u] && unit_ram_addr[u] == '0 && unit_ram_wdata[u] == '0
                     && unit_mul_a[u] == '0 && unit_mul_b[u] == '0 && !unit_cache_we[u]
                     && unit_cache_widx[u] == '0 && unit_cache_wdata[u] == '0
                     && unit_cache_ridx[u] == '0)
    else $error("step unit %0d active outside its step", u);
  end

  a_form_quiet :
  assert property (run_r.step != STEP_FORM |-> !form_low && !o_win_rd);

  a_chol_quiet :
  assert property (run_r.step != STEP_CHOL |-> !chol_fail && !chol_g_we);

  a_inv_quiet :
  assert property (run_r.step != STEP_INV |-> !inv_fail);
`endif

endmodule
