// ============================================================================
// coef_formal.sv : proof harness, one access per coefficient bank RAM
// ============================================================================

module coef_formal
  import ino_pkg::*;
#(
    parameter  int PIXELS    = 16,
    parameter  int DET_BANDS = 8,
    parameter  int LANES     = 4,
    parameter  int SEGMENTS  = 2,
    localparam int W_WORDS   = w_words(DET_BANDS),
    localparam int W_AW      = $clog2(W_WORDS)
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input sched_t                     i_sched,
    input seq_ctx_t                   i_ctx,
    input seg_sched_t                 i_seg,
    input logic                       i_w_rd,
    input logic       [     W_AW-1:0] i_w_addr,
    input logic                       i_mu_rd,
    input logic       [          5:0] i_mu_addr,
    input logic                       i_host_mode,
    input logic                       i_upload_done,
    input logic       [SEGMENT_W-1:0] i_upload_seg,
    input logic                       i_segmented_cfg,
    input host_req_t                  i_host,
    input logic                       i_fact_wr,
    input logic       [     W_AW-1:0] i_fact_w_addr,
    input logic       [ W_WORD_W-1:0] i_fact_w_data,
    input logic                       i_fact_mu_wr,
    input logic       [          5:0] i_fact_mu_addr,
    input logic       [     MU_W-1:0] i_fact_mu_data,
    input logic                       i_fact_done,
    input logic       [     WE_W-1:0] i_fact_exp,
    input logic       [          7:0] i_fact_window,
    input logic                       i_fact_fail,
    input logic       [SEGMENT_W-1:0] i_fact_seg
);

  localparam int SLOTS = slots_per_line(PIXELS, LANES);
  localparam int BANKS = 2;
  localparam int HOST_GAP = 3;
  localparam logic [SEGMENT_W-1:0] LAST_SEG = SEGMENT_W'(SEGMENTS - 1);

  sched_t     sched;
  seq_ctx_t   ctx;
  seg_sched_t seg;

  assign sched = i_sched;
  assign ctx   = i_ctx;
  assign seg   = i_seg;

  // ==========================================================================
  // Coefficient bank
  // ==========================================================================
  logic      [    W_WORD_W-1:0]      w_rdata;
  logic                              w_ok;
  logic      [        WE_W-1:0]      w_exp;
  logic      [        MU_W-1:0]      mu_rdata;
  logic                              mu_ok;
  host_rsp_t                         host_rsp;
  logic                              active_valid;
  logic                              active_host;
  logic                              active_stale;
  logic      [             7:0]      active_window;
  logic                              active_bank;
  logic                              pending;
  logic                              upload_open;
  logic      [MAX_SEGMENTS-1:0]      seg_valid;
  logic      [MAX_SEGMENTS-1:0]      seg_host;
  logic      [MAX_SEGMENTS-1:0]      seg_stale;
  logic      [MAX_SEGMENTS-1:0]      seg_pending;
  logic      [MAX_SEGMENTS-1:0]      seg_bank;
  logic      [MAX_SEGMENTS-1:0][7:0] seg_window;
  edac_evt_t [  4*SEGMENTS-1:0]      evt;

  ino_coef_bank #(
      .DET_BANDS(DET_BANDS),
      .SEGMENTS (SEGMENTS)
  ) u_bank (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sched        (sched),
      .i_ctx          (ctx),
      .i_seg          (seg),
      .i_w_rd         (i_w_rd),
      .i_w_addr       (i_w_addr),
      .o_w_rdata      (w_rdata),
      .o_w_ok         (w_ok),
      .o_w_exp        (w_exp),
      .i_mu_rd        (i_mu_rd),
      .i_mu_addr      (i_mu_addr),
      .o_mu_rdata     (mu_rdata),
      .o_mu_ok        (mu_ok),
      .i_host_mode    (i_host_mode),
      .i_upload_done  (i_upload_done),
      .i_upload_seg   (i_upload_seg),
      .i_segmented_cfg(i_segmented_cfg),
      .i_host         (i_host),
      .o_host         (host_rsp),
      .i_fact_wr      (i_fact_wr),
      .i_fact_w_addr  (i_fact_w_addr),
      .i_fact_w_data  (i_fact_w_data),
      .i_fact_mu_wr   (i_fact_mu_wr),
      .i_fact_mu_addr (i_fact_mu_addr),
      .i_fact_mu_data (i_fact_mu_data),
      .i_fact_done    (i_fact_done),
      .i_fact_exp     (i_fact_exp),
      .i_fact_window  (i_fact_window),
      .i_fact_fail    (i_fact_fail),
      .i_fact_seg     (i_fact_seg),
      .o_active_valid (active_valid),
      .o_active_host  (active_host),
      .o_active_stale (active_stale),
      .o_active_window(active_window),
      .o_active_bank  (active_bank),
      .o_pending      (pending),
      .o_upload_open  (upload_open),
      .o_seg_valid    (seg_valid),
      .o_seg_host     (seg_host),
      .o_seg_stale    (seg_stale),
      .o_seg_pending  (seg_pending),
      .o_seg_bank     (seg_bank),
      .o_seg_window   (seg_window),
      .o_evt          (evt)
  );

  // ==========================================================================
  // Environment: schedule
  // ==========================================================================
  // The schedule is free apart from these rules of the specification: a line
  // starts at slot 0, cycle 0, and slot 0 holds pixel slot 0 of segment 0
  // (Inowroclaw-RXD Specification, sections 3.1 and 11.3). The segment
  // fields name segments in use, once
  // each in the masks, with all SEGMENTS in use in the segmented mode and
  // segment 0 alone in the global mode. A mode change comes with a restart
  // line, and segment restarts come with the start of a segmented line that
  // is no restart line, for segments in use (sections 11.1 and 11.4). Reset
  // is held in the first cycle only.
  logic                    first_r = 1'b1;
  logic [MAX_SEGMENTS-1:0] in_use_mask;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  assign in_use_mask = seg.segmented ? MAX_SEGMENTS'((1 << SEGMENTS) - 1) : MAX_SEGMENTS'(1);

  always_comb begin
    assume (i_rst_n == !first_r);
    assume (sched.line_start == (sched.run && (sched.slot == '0) && (sched.cyc == '0)));
    assume (!sched.line_start || (seg.feed_seg == '0));
    assume (seg.segmented == ctx.line.segmented);
    assume (seg.last_seg == (seg.segmented ? LAST_SEG : '0));
    assume (seg.feed_seg <= seg.last_seg);
    assume (seg.score_seg <= seg.last_seg);
    assume (seg.feed_mask == (MAX_SEGMENTS'(1) << seg.feed_seg));
    assume (seg.score_mask == (MAX_SEGMENTS'(1) << seg.score_seg));
    assume (!seg.run_start || (seg.run_seg <= seg.last_seg));
    assume (!ctx.line.mode_change || ctx.line.restart);
    assume ((seg.seg_restart & ~in_use_mask) == '0);
    assume ((seg.seg_restart == '0) || (sched.line_start && seg.segmented && !ctx.line.restart));
  end

  // ==========================================================================
  // Environment: reads
  // ==========================================================================
  // The score engine reads W word w of the segment of slot q - 1 at cycle w of
  // slot q, 1 <= q <= SLOTS, and the feed reads mu for pixel slot q < SLOTS
  // within slot q (section 3.1). The cycles and addresses are otherwise free.
  always_comb begin
    assume (!i_w_rd || (sched.run && (sched.slot != '0) && (int'(sched.slot) <= SLOTS)
                        && (int'(sched.cyc) < W_WORDS)));
    assume (int'(i_w_addr) < W_WORDS);
    assume (!i_mu_rd || (sched.run && (int'(sched.slot) < SLOTS)));
    assume (int'(i_mu_addr) < DET_BANDS);
  end

  // ==========================================================================
  // Environment: factorization engine
  // ==========================================================================
  // A run starts with the sequencer's run start, writes and ends for the
  // segment of that run, and is over before the next line begins. Step 5
  // ends before the run end cycle, and a run ends once, good or failed
  // (sections 10.1 and 11.3). Cycles within the run are free.
  logic                 run_r = 1'b0;
  logic [SEGMENT_W-1:0] run_seg_r = '0;
  logic                 fact_event;
  logic                 fact_end;

  assign fact_end   = i_fact_done | i_fact_fail;
  assign fact_event = i_fact_wr | i_fact_mu_wr | fact_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r     <= 1'b0;
      run_seg_r <= '0;
    end else if (seg.run_start) begin
      run_r     <= 1'b1;
      run_seg_r <= seg.run_seg;
    end else if (sched.line_start || fact_end) begin
      run_r <= 1'b0;
    end
  end

  always_comb begin
    assume (!fact_event || (run_r && !sched.line_start && (i_fact_seg == run_seg_r)));
    assume (!(fact_end && (i_fact_wr || i_fact_mu_wr)));
    assume (!(i_fact_done && i_fact_fail));
    assume (int'(i_fact_w_addr) < W_WORDS);
    assume (int'(i_fact_mu_addr) < DET_BANDS);
  end

  // ==========================================================================
  // Environment: host
  // ==========================================================================
  // The register port has one write in flight, so a unit window write, a CMD
  // pulse and a change of CTRL or UPLOAD_SEG come at least HOST_GAP cycles
  // apart (a window write to the next local write takes seven). UPLOAD_SEG
  // refuses a value of SEGMENTS or more and any change while an upload is
  // open (Inowroclaw-RXD Interface Specification, section 4). Reads and
  // addresses are free.
  logic                 host_mode_r = 1'b0;
  logic                 segmented_cfg_r = 1'b0;
  logic [SEGMENT_W-1:0] upload_seg_r = '0;
  logic [          1:0] host_since_r = 2'(HOST_GAP);
  logic [          4:0] host_writes;
  logic                 host_event;

  assign host_writes = {
    i_host.req && i_host.we,
    i_upload_done,
    i_host_mode != host_mode_r,
    i_segmented_cfg != segmented_cfg_r,
    i_upload_seg != upload_seg_r
  };
  assign host_event = (host_writes != '0);

  always_ff @(posedge i_clk) begin
    host_mode_r     <= i_host_mode;
    segmented_cfg_r <= i_segmented_cfg;
    upload_seg_r    <= i_upload_seg;
    if (host_event) begin
      host_since_r <= 2'd1;
    end else if (host_since_r != 2'(HOST_GAP)) begin
      host_since_r <= host_since_r + 1'b1;
    end
  end

  always_comb begin
    assume (!host_event || (host_since_r == 2'(HOST_GAP)));
    assume ((host_writes & (host_writes - 1'b1)) == '0);
    assume (int'(i_upload_seg) < SEGMENTS);
    assume (!u_bank.upload_open_r || (i_upload_seg == upload_seg_r));
    if (first_r) begin
      assume (!i_host_mode && !i_segmented_cfg && (i_upload_seg == '0) && !i_host.req
              && !i_upload_done);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // Every W and mu RAM takes at most one of: an owner read (score engine or
  // feed), an engine write and a host write. The writers are told apart by
  // the request that led to the registered write.
  logic [SEGMENTS-1:0] engine_w_r = '0;
  logic [SEGMENTS-1:0] engine_mu_r = '0;
  logic [SEGMENTS-1:0] host_w_r = '0;
  logic [SEGMENTS-1:0] host_mu_r = '0;

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < SEGMENTS; g++) begin
      engine_w_r[g]  <= u_bank.fact_en && i_fact_wr && (int'(i_fact_seg) == g);
      engine_mu_r[g] <= u_bank.fact_en && i_fact_mu_wr && (int'(i_fact_seg) == g);
      host_w_r[g]    <= u_bank.hw_word_wr && (int'(u_bank.host_seg) == g);
      host_mu_r[g]   <= u_bank.hw_mu_r && (int'(u_bank.host_seg) == g);
    end
  end

  // The checks that look one cycle back skip the cycle after reset
  logic                 first_past_r = 1'b1;
  logic                 upload_open_past_r = 1'b0;
  logic [SEGMENT_W-1:0] upload_seg_past_r = '0;

  always_ff @(posedge i_clk) begin
    first_past_r       <= first_r;
    upload_open_past_r <= u_bank.upload_open_r;
    upload_seg_past_r  <= u_bank.upload_seg_r;
  end

  for (genvar g = 0; g < SEGMENTS; g++) begin : g_seg
    logic [BANKS-1:0][2:0] w_access;
    logic [BANKS-1:0][2:0] mu_access;
    logic                  swap;
    logic                  act_now;
    logic                  active_r;
    logic [BANKS-1:0]      valid_r;
    logic [BANKS-1:0]      pending_r;
    logic [BANKS-1:0]      w_wr;
    logic [BANKS-1:0]      mu_wr;
    logic [BANKS-1:0]      w_read;
    logic [BANKS-1:0]      mu_read;
    logic [BANKS-1:0]      read_sel;
    logic [BANKS-1:0]      mu_sel;
    logic [BANKS-1:0]      early_sel;
    logic [BANKS-1:0]      active_sel;
    logic                  in_use;
    logic                  seg_w_rd;
    logic                  seg_mu_rd;

    assign swap       = u_bank.g_seg[g].u_seg.swap;
    assign act_now    = u_bank.g_seg[g].u_seg.act_now;
    assign active_r   = u_bank.g_seg[g].u_seg.active_r;
    assign valid_r    = u_bank.g_seg[g].u_seg.valid_r;
    assign pending_r  = u_bank.g_seg[g].u_seg.pending_r;
    assign w_wr       = u_bank.g_seg[g].u_seg.request_r.w_wr;
    assign mu_wr      = u_bank.g_seg[g].u_seg.request_r.mu_wr;
    assign read_sel   = u_bank.g_seg[g].u_seg.request_r.read_sel;
    assign w_read     = u_bank.g_seg[g].u_seg.w_read;
    assign mu_read    = u_bank.g_seg[g].u_seg.mu_read;
    assign mu_sel     = u_bank.g_seg[g].u_seg.mu_sel;
    assign early_sel  = u_bank.g_seg[g].u_seg.early_sel;
    assign in_use     = u_bank.in_use[g];
    assign seg_w_rd   = u_bank.w_rd_seg[g];
    assign seg_mu_rd  = u_bank.mu_rd_seg[g];

    assign active_sel = valid_r[act_now] ? BANKS'(1) << act_now : '0;

    // Conditions of the checks one cycle later
    logic             active_past_r = 1'b0;
    logic             swap_allowed_r = 1'b0;
    logic             mode_change_r = 1'b0;
    logic             new_mode_r = 1'b0;
    logic             seg_restart_r = 1'b0;
    logic [BANKS-1:0] host_r;
    logic [BANKS-1:0] mode_r;

    assign host_r = u_bank.g_seg[g].u_seg.host_r;
    assign mode_r = u_bank.g_seg[g].u_seg.mode_r;

    always_ff @(posedge i_clk) begin
      active_past_r <= active_r;
      swap_allowed_r <= sched.line_start && ctx.block_first && in_use;
      mode_change_r  <= u_bank.g_seg[g].u_seg.mode_now && !u_bank.g_seg[g].u_seg.i_upload_done
                        && !u_bank.g_seg[g].u_seg.i_fact_done;
      new_mode_r <= ctx.line.segmented;
      seg_restart_r <= sched.line_start && seg.seg_restart[g] && !u_bank.g_seg[g].u_seg.i_fact_done;
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_ram
      assign w_access[b]  = {w_read[b], w_wr[b] & engine_w_r[g], w_wr[b] & host_w_r[g]};
      assign mu_access[b] = {mu_read[b], mu_wr[b] & engine_mu_r[g], mu_wr[b] & host_mu_r[g]};
    end

    always_comb begin
      if (!first_r && i_rst_n) begin
        for (int b = 0; b < BANKS; b++) begin
          assert ((w_access[b] & (w_access[b] - 3'd1)) == '0);
          assert ((mu_access[b] & (mu_access[b] - 3'd1)) == '0);

          // a_w_one_owner, a_mu_one_owner
          assert (!(w_wr[b] && w_read[b]));
          assert (!(mu_wr[b] && mu_read[b]));
        end

        // a_swap_needs_pending, a_active_not_written, a_write_one_ram,
        // a_written_half_not_pending
        assert (!swap || pending_r[~active_r]);
        assert (!w_wr[act_now] && !mu_wr[act_now]);
        assert ((w_wr != '1) && (mu_wr != '1));
        assert (((w_wr == '0) && (mu_wr == '0)) || !pending_r[~active_r]);

        // a_swap_early
        assert (!(sched.line_start && ctx.block_first && in_use) || (early_sel == active_sel));

        // a_no_swap_read
        if (g != 0) begin
          assert (!(seg_mu_rd && sched.line_start));
        end

        // a_w_read_select, a_mu_read_select
        assert (!seg_w_rd || (!swap && (read_sel == active_sel)));
        assert (!seg_mu_rd || (mu_sel == active_sel));

        // a_swap_at_block_start, a_mode_change_drops, a_segment_restart_drops
        if (!first_past_r) begin
          assert ((active_r == active_past_r) || swap_allowed_r);
          assert (!mode_change_r || ((valid_r & ~(host_r & ~(mode_r ^{BANKS{new_mode_r}}))) == '0));
          assert (!seg_restart_r || (((valid_r | pending_r) & ~host_r) == '0));
        end

        // a_done_exclusive
        assert (!(u_bank.g_seg[g].u_seg.i_upload_done && u_bank.g_seg[g].u_seg.i_fact_done));
      end
    end
  end

  logic [SEGMENTS-1:0] w_rd_seg;
  logic [SEGMENTS-1:0] mu_rd_seg;
  logic [SEGMENTS-1:0] seg_w_ok;
  logic [SEGMENTS-1:0] seg_mu_ok;

  assign w_rd_seg  = u_bank.w_rd_seg;
  assign mu_rd_seg = u_bank.mu_rd_seg;
  assign seg_w_ok  = u_bank.seg_w_ok;
  assign seg_mu_ok = u_bank.seg_mu_ok;

  // Bank assertions: a_w_read_one_segment, a_mu_read_one_segment,
  // a_return_one_segment, a_host_or_run_write, a_upload_seg_range,
  // a_fact_seg_range
  always_comb begin
    if (!first_r && i_rst_n) begin
      assert (!i_w_rd || ((w_rd_seg != '0) && ((w_rd_seg & (w_rd_seg - 1'b1)) == '0)));
      assert (!i_mu_rd || ((mu_rd_seg != '0) && ((mu_rd_seg & (mu_rd_seg - 1'b1)) == '0)));
      assert ((seg_w_ok & (seg_w_ok - 1'b1)) == '0);
      assert ((seg_mu_ok & (seg_mu_ok - 1'b1)) == '0);
      assert (!(u_bank.hw_any && u_bank.fact_en && (i_fact_wr || i_fact_mu_wr)));
      assert (!u_bank.upload_first || (int'(u_bank.hw_r.seg) < SEGMENTS));
      assert (!(u_bank.fact_en && fact_event) || (int'(i_fact_seg) < SEGMENTS));

      // a_upload_seg_held
      assert (first_past_r || !(u_bank.upload_open_r && upload_open_past_r)
              || (u_bank.upload_seg_r == upload_seg_past_r));
    end
  end

  // ==========================================================================
  // Strengthening for induction
  // ==========================================================================
  // A run belongs to a segment of the build, and an accepted host write was
  // requested in the previous cycle under HOST_MODE.
  always_comb begin
    if (!first_r && i_rst_n) begin
      assert (!run_r || (int'(run_seg_r) < SEGMENTS));
      assert (!u_bank.hw_any || ((host_since_r == 2'd1) && host_mode_r));
      assert (host_since_r != '0);
    end
  end

  // Registered writes go to the half that was inactive when they were
  // requested, and a half being written or uploaded is never pending.
  for (genvar g = 0; g < SEGMENTS; g++) begin : g_strengthen
    logic writer;
    logic uploading;

    assign writer    = engine_w_r[g] || engine_mu_r[g] || host_w_r[g] || host_mu_r[g];
    assign uploading = u_bank.upload_open_r && (int'(u_bank.upload_seg_r) == g);

    always_comb begin
      if (!first_r && i_rst_n) begin
        assert (!g_seg[g].w_wr[g_seg[g].active_r] && !g_seg[g].mu_wr[g_seg[g].active_r]);
        assert ((g_seg[g].w_wr == '0) || engine_w_r[g] || host_w_r[g]);
        assert ((g_seg[g].mu_wr == '0) || engine_mu_r[g] || host_mu_r[g]);
        assert (!(writer || uploading) || !g_seg[g].pending_r[~g_seg[g].active_r]);
      end
    end
  end

endmodule
