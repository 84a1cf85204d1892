// ============================================================================
// ino_edac_ram.sv : SECDED-protected single-port RAM with scrubbing
// ============================================================================

module ino_edac_ram
  import ino_pkg::*;
  import ino_secded_pkg::*;
#(
    parameter int      WORDS      = 256,
    parameter int      DATA_W     = 32,
    parameter mem_id_e MEM        = MEM_WORK,
    parameter int      INST       = 0,
    parameter int      WRITE_BACK = 1,
    parameter int      SWEEP      = 0,
    parameter int      SPLIT      = 1,
    parameter int      HELD_WORDS = 4,
    parameter int      ADDR_W     = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_req,
    input  logic                   i_we,
    input  logic      [ADDR_W-1:0] i_addr,
    input  logic      [DATA_W-1:0] i_wdata,
    input  logic                   i_free,
    input  logic                   i_sweep_en,
    input  logic      [ADDR_W-1:0] i_sweep_last,
    output logic                   o_rvalid,
    output logic      [DATA_W-1:0] o_rdata,
    output logic      [ SPLIT-1:0] o_rerr,
    output edac_evt_t [ SPLIT-1:0] o_evt,
    output logic                   o_sweep_dbl
);

  // ==========================================================================
  // Word layout
  // ==========================================================================
  // Stored word: {check bits of part SPLIT-1 .. part 0, data}
  localparam int PART_W = DATA_W / SPLIT;
  localparam int PART_CHECK_W = secded_check_w(PART_W);
  localparam int CHECK_W = SPLIT * PART_CHECK_W;
  localparam int RAM_W = DATA_W + CHECK_W;

  // ==========================================================================
  // Signals
  // ==========================================================================
  logic                         owner_write;
  logic                         writeback_go;
  logic                         walk_ready;
  logic                         walk_go;
  logic      [      ADDR_W-1:0] walk_addr;
  logic      [      ADDR_W-1:0] idle_addr;

  logic      [     CHECK_W-1:0] owner_check;
  logic      [       RAM_W-1:0] owner_code;

  logic                         ram_en;
  logic                         ram_we;
  logic      [      ADDR_W-1:0] ram_addr;
  logic      [       RAM_W-1:0] ram_wdata;
  logic      [       RAM_W-1:0] ram_rdata;

  logic                         owner_read_nxt;
  logic                         owner_read_r;
  logic                         walk_read_r;
  logic      [      ADDR_W-1:0] read_addr_r;

  logic      [      DATA_W-1:0] read_data;
  logic      [     CHECK_W-1:0] read_check;
  logic      [       SPLIT-1:0] read_single;
  logic      [       SPLIT-1:0] read_double;
  logic      [PART_CHECK_W-1:0] read_syndrome  [SPLIT];

  logic                         read_valid;
  logic                         superseded;
  logic                         want_writeback;
  logic                         capture;
  logic                         hold_load;
  logic                         hold_valid_r;
  logic      [      ADDR_W-1:0] hold_addr_r;
  logic      [       RAM_W-1:0] hold_code_r;

  logic                         rvalid_r;
  logic      [      DATA_W-1:0] rdata_r;
  logic      [       SPLIT-1:0] rerr_r;
  edac_evt_t [       SPLIT-1:0] evt_nxt;
  edac_evt_t [       SPLIT-1:0] evt_r;
  logic                         sweep_dbl_r;

  // ==========================================================================
  // Access select
  // ==========================================================================
  // Owner first, then a held write-back, then the walker. The walker waits
  // while a correction is on its way into the holding register, so its own
  // findings are not lost to a full register.
  //
  // The RAM is enabled for the walker's read before the wait is known, to
  // keep the decode off the enable and the macro read selects. A read that
  // waits is not taken into the read flags, so its word is never used, and
  // the walker reads the same word again.
  //
  // A write-back also waits for a write enable without a request, because
  // the write data is picked by the write enable alone (below).
  assign owner_write  = i_req && i_we;
  assign writeback_go = (WRITE_BACK != 0) && hold_valid_r && i_free && i_sweep_en && !i_we;
  assign walk_ready   = (SWEEP != 0) && i_free && i_sweep_en && !hold_valid_r;
  assign walk_go      = walk_ready && !capture;

  // Address and write enable are muxed by the request alone. Without a
  // request only a write-back (full holding register) or a walker read
  // (empty holding register) can use them, and the RAM ignores both while
  // it is not enabled.
  assign idle_addr    = hold_valid_r ? hold_addr_r : walk_addr;

  assign ram_en       = i_req || writeback_go || walk_ready;
  assign ram_we       = owner_write || (!i_req && writeback_go);
  assign ram_addr     = i_req ? i_addr : idle_addr;

  if (SWEEP != 0) begin : g_walker
    ino_scrub_walker #(
        .WORDS (WORDS),
        .ADDR_W(ADDR_W)
    ) u_walker (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_step (walk_go),
        .i_last (i_sweep_last),
        .o_addr (walk_addr)
    );
  end else begin : g_no_walker
    assign walk_addr = '0;
  end

  // ==========================================================================
  // Encode and store
  // ==========================================================================
  // Only the owner's data is encoded here. The holding register already
  // carries a full codeword, so the select sits behind the encoder. The
  // select takes the write enable rather than the request, which comes late
  // and would then fan out over the whole word.
  for (genvar p = 0; p < SPLIT; p++) begin : g_encode
    ino_secded_enc #(
        .DATA_W(PART_W)
    ) u_enc (
        .i_data (i_wdata[p*PART_W+:PART_W]),
        .o_check(owner_check[p*PART_CHECK_W+:PART_CHECK_W])
    );
  end

  assign owner_code = {owner_check, i_wdata};
  assign ram_wdata  = i_we ? owner_code : hold_code_r;

  ino_ram_sp #(
      .WORDS (WORDS),
      .WIDTH (RAM_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // ==========================================================================
  // Read in flight
  // ==========================================================================
  // The flags and address of a read decide whether and where its correction
  // is written back, so they are triplicated
  assign owner_read_nxt = i_req && !i_we;

  ino_tmr_reg #(
      .WIDTH      (ADDR_W + 2),
      .RESET_VALUE('0)
  ) u_read_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    ({owner_read_nxt, walk_go, ram_addr}),
      .o_q    ({owner_read_r, walk_read_r, read_addr_r})
  );

  // ==========================================================================
  // Decode
  // ==========================================================================
  for (genvar p = 0; p < SPLIT; p++) begin : g_decode
    ino_secded_dec #(
        .DATA_W(PART_W)
    ) u_dec (
        .i_code    ({ram_rdata[DATA_W+p*PART_CHECK_W+:PART_CHECK_W], ram_rdata[p*PART_W+:PART_W]}),
        .o_data    (read_data[p*PART_W+:PART_W]),
        .o_single  (read_single[p]),
        .o_double  (read_double[p]),
        .o_syndrome(read_syndrome[p])
    );

    // A syndrome of weight one points at a stored check bit
    for (genvar row = 0; row < PART_CHECK_W; row++) begin : g_check
      assign read_check[p*PART_CHECK_W+row] = ram_rdata[DATA_W+p*PART_CHECK_W+row]
                                              ^ (read_syndrome[p] == (PART_CHECK_W'(1) << row));
    end
  end

  // ==========================================================================
  // Holding register
  // ==========================================================================
  // The corrected word is held as a whole codeword, check bits included, so a
  // write-back needs no encoder. An owner write to the word now being decoded
  // supersedes the correction. A word with an uncorrectable part is never
  // written back, since that would store a valid code over bad data.
  assign read_valid = owner_read_r || walk_read_r;
  assign superseded = owner_write && (i_addr == read_addr_r);
  assign want_writeback = (WRITE_BACK != 0) && read_valid && i_sweep_en && !superseded
                          && (|read_single) && !(|read_double);
  assign capture        = want_writeback
                          && (!hold_valid_r || writeback_go || (hold_addr_r == read_addr_r));

  // The word and address load on every read that meets a free holding
  // register, whatever the decode finds, and only hold_valid_r waits for the
  // decode flags. This keeps the flags off the load enable of the whole
  // codeword, the longest path of the wrapper. A read of the held address
  // leaves the word as it is, because it can only correct to the same
  // codeword. The enable takes voted flags only, since a stray load would
  // put another word under the held address.
  assign hold_load = read_valid && (!hold_valid_r || writeback_go);

  // The flag and address of the held word steer the write-back and are
  // triplicated. A flip of the held codeword is left to the code, because the
  // write-back stores it with one bit wrong and the next read corrects it.
  // Without write-back nothing is captured, so the holding word is tied off
  // rather than left as flops that nothing loads.
  if (WRITE_BACK != 0) begin : g_hold
    logic hold_valid_nxt;

    always_comb begin
      hold_valid_nxt = hold_valid_r;
      if (capture) begin
        hold_valid_nxt = 1'b1;
      end else if (writeback_go || (owner_write && (i_addr == hold_addr_r))) begin
        hold_valid_nxt = 1'b0;
      end
    end

    ino_tmr_reg #(
        .WIDTH      (1),
        .RESET_VALUE(1'b0)
    ) u_hold_valid_reg (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (1'b1),
        .i_d    (hold_valid_nxt),
        .o_q    (hold_valid_r)
    );

    ino_tmr_reg #(
        .WIDTH      (ADDR_W),
        .RESET_VALUE('0)
    ) u_hold_addr_reg (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (hold_load),
        .i_d    (read_addr_r),
        .o_q    (hold_addr_r)
    );

    always_ff @(posedge i_clk) begin
      if (hold_load) begin
        hold_code_r <= {read_check, read_data};
      end
    end
  end else begin : g_hold_tie
    assign hold_valid_r = 1'b0;
    assign hold_addr_r  = '0;
    assign hold_code_r  = '0;
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  // A correction that wanted a write-back and did not get one is lost, both
  // for a full holding register and for a word with an uncorrectable part.
  always_comb begin
    for (int p = 0; p < SPLIT; p++) begin
      evt_nxt[p] = '0;
      evt_nxt[p].valid = read_valid && (read_single[p] || read_double[p]);
      evt_nxt[p].dbl = read_double[p];
      evt_nxt[p].lost     = (WRITE_BACK != 0) && read_valid && i_sweep_en && !superseded
                            && read_single[p] && !capture;
      evt_nxt[p].sweep = walk_read_r;
      evt_nxt[p].mem = MEM;
      evt_nxt[p].inst = 4'(INST);
      evt_nxt[p].addr = EVT_ADDR_W'(read_addr_r);
      evt_nxt[p].syndrome = EVT_SYN_W'(read_syndrome[p]);
      if (!evt_nxt[p].valid) begin
        evt_nxt[p] = '0;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rvalid_r    <= 1'b0;
      rerr_r      <= '0;
      evt_r       <= '0;
      sweep_dbl_r <= 1'b0;
    end else begin
      rvalid_r    <= owner_read_r;
      rerr_r      <= owner_read_r ? read_double : '0;
      evt_r       <= evt_nxt;
      sweep_dbl_r <= walk_read_r && (|read_double);
    end
  end

  always_ff @(posedge i_clk) begin
    if (owner_read_r) begin
      rdata_r <= read_data;
    end
  end

  // ==========================================================================
  // Uncorrectable words reported once
  // ==========================================================================
  // A swept memory holds the address of every uncorrectable word that it
  // reported, up to HELD_WORDS of them, and keeps quiet about these
  // addresses, from any reader, until the owner writes them again. Owners
  // still see every error on o_rerr and o_sweep_dbl. A bad word that finds
  // every entry in use is reported on each read until an entry is freed.
  // Replacing a held address instead would make a sweep over one more bad
  // word than entries report all of them on every pass.
  //
  // The address and write are compared a cycle late, on flops, to keep the
  // compare off the owner's address path. A write in the cycle after the
  // reporting read has already replaced the word, so it holds nothing.
  if (SWEEP != 0) begin : g_report_once
    logic                  owner_write_r;
    logic [    ADDR_W-1:0] evt_addr_r;
    logic                  evt_dbl;
    logic                  rewritten;
    logic [HELD_WORDS-1:0] held_hit;
    logic [HELD_WORDS-1:0] held_clear;
    logic [HELD_WORDS-1:0] held_kept;
    logic                  held_taken;
    logic [HELD_WORDS-1:0] held_load;
    logic                  report;
    logic                  insert;
    logic [HELD_WORDS-1:0] held_valid_r;
    logic [    ADDR_W-1:0] held_addr_r   [HELD_WORDS];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        owner_write_r <= 1'b0;
      end else begin
        owner_write_r <= owner_write;
      end
    end

    always_ff @(posedge i_clk) begin
      evt_addr_r <= read_addr_r;
    end

    always_comb begin
      evt_dbl = 1'b0;
      for (int p = 0; p < SPLIT; p++) begin
        evt_dbl |= evt_r[p].valid && evt_r[p].dbl;
      end
    end

    // Held address compares
    always_comb begin
      for (int e = 0; e < HELD_WORDS; e++) begin
        held_hit[e]   = held_valid_r[e] && (held_addr_r[e] == evt_addr_r);
        held_clear[e] = owner_write_r && (held_addr_r[e] == read_addr_r);
      end
    end

    assign rewritten = owner_write_r && (read_addr_r == evt_addr_r);
    assign report    = !(|held_hit);
    assign insert    = evt_dbl && report && !rewritten;
    assign held_kept = held_valid_r & ~held_clear;

    // Lowest free entry takes the new address
    always_comb begin
      held_taken = !insert;
      for (int e = 0; e < HELD_WORDS; e++) begin
        held_load[e] = !held_taken && !held_kept[e];
        held_taken |= !held_kept[e];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        held_valid_r <= '0;
      end else begin
        held_valid_r <= held_kept | held_load;
      end
    end

    always_ff @(posedge i_clk) begin
      for (int e = 0; e < HELD_WORDS; e++) begin
        if (held_load[e]) begin
          held_addr_r[e] <= evt_addr_r;
        end
      end
    end

    for (genvar p = 0; p < SPLIT; p++) begin : g_quiet
      assign o_evt[p] = (!report && evt_r[p].dbl) ? '0 : evt_r[p];
    end

  end else begin : g_report_all
    assign o_evt = evt_r;
  end

  assign o_rvalid    = rvalid_r;
  assign o_rdata     = rdata_r;
  assign o_rerr      = rerr_r;
  assign o_sweep_dbl = sweep_dbl_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (SPLIT inside {1, 2} && (DATA_W % SPLIT) == 0)
    else $fatal(1, "ino_edac_ram: SPLIT %0d does not divide DATA_W %0d", SPLIT, DATA_W);
    assert (ADDR_W <= EVT_ADDR_W && INST >= 0 && INST < 16)
    else $fatal(1, "ino_edac_ram: address or instance does not fit the event");
    assert (HELD_WORDS >= 1)
    else $fatal(1, "ino_edac_ram: HELD_WORDS %0d is below one", HELD_WORDS);
  end

  a_free_without_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_req && i_free));

  // A write-back waits while i_we is high, so an owner must never hold a
  // write enable without its request
  a_write_with_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we |-> i_req);

  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_req, writeback_go, walk_ready}
  ));

  if (WRITE_BACK == 0) begin : g_no_hold
    a_no_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !hold_valid_r);
  end

  a_owner_address_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req |-> (int'(i_addr) < WORDS));

  // The granted access alone drives the RAM port
  a_owner_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_req |-> ram_en && (ram_we == i_we) && (ram_addr == i_addr));

  a_writeback_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   writeback_go |-> ram_en && ram_we && (ram_addr == hold_addr_r)
                                    && (ram_wdata == hold_code_r));

  a_walk_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   walk_ready |-> ram_en && !ram_we && (ram_addr == walk_addr));

  // The read of a waiting walker is not taken
  a_walk_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && walk_ready && !walk_go |=> !walk_read_r);

  // An owner write cancels a correction of its word, held or on its way
  a_superseded_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) superseded |-> !capture);

  a_owner_write_cancels :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && owner_write && hold_valid_r && (i_addr == hold_addr_r) && !capture
                   |=> !hold_valid_r);

  // A correction that leaves the holding register as it is must be of the
  // held address, so the held codeword stays right
  a_capture_without_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   capture && !hold_load |-> hold_valid_r && (hold_addr_r == read_addr_r));

  // A capture holds the word and address of its read, and both stay until
  // the next load, so a write-back stores the word at the address it was
  // read from
  if (WRITE_BACK != 0) begin : g_hold_checks
    a_capture_holds_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_rst_n && capture && hold_load
                     |=> hold_valid_r && (hold_addr_r == $past(read_addr_r))
                         && (hold_code_r == $past({read_check, read_data})));

    a_held_word_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_rst_n && hold_valid_r && !hold_load
                     |=> $stable(hold_addr_r) && $stable(hold_code_r));
  end

  // Every held address is held once, and a reported bad word takes one
  // entry unless it was rewritten or every entry is in use
  if (SWEEP != 0) begin : g_held_checks
    for (genvar e = 0; e < HELD_WORDS; e++) begin : g_held
      for (genvar f = e + 1; f < HELD_WORDS; f++) begin : g_other
        a_held_unique :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
                         !(g_report_once.held_valid_r[e] && g_report_once.held_valid_r[f]
                           && (g_report_once.held_addr_r[e] == g_report_once.held_addr_r[f])));
      end
    end

    a_reported_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     g_report_once.insert && !(&g_report_once.held_kept)
                     |-> (g_report_once.held_load != '0));
  end
`endif

endmodule
