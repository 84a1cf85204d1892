// ============================================================================
// edac_formal.sv : proof harness, SECDED RAM wrapper access and write-back
// ============================================================================

module edac_formal
  import ino_pkg::*;
  import ino_secded_pkg::*;
#(
    parameter int WORDS  = 4,
    parameter int DATA_W = 8,
    parameter int SPLIT  = 1,
    parameter int SWEEP  = 1,
    parameter int ADDR_W = $clog2(WORDS)
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_req,
    input logic              i_we,
    input logic [ADDR_W-1:0] i_addr,
    input logic [DATA_W-1:0] i_wdata,
    input logic              i_free,
    input logic              i_sweep_en,
    input logic [      7:0]  i_flip_bit,
    input logic              i_flip,
    input logic [      7:0]  i_flip_bit2,
    input logic              i_flip2,
    input logic              i_upset,
    input logic [      1:0]  i_upset_reg,
    input logic [      1:0]  i_upset_copy,
    input logic [      7:0]  i_upset_bit
);

  localparam int PART_W = DATA_W / SPLIT;
  localparam int PART_CHECK_W = secded_check_w(PART_W);
  localparam int RAM_W = DATA_W + SPLIT * PART_CHECK_W;

  logic                         rvalid;
  logic      [      DATA_W-1:0] rdata;
  logic      [       SPLIT-1:0] rerr;
  edac_evt_t [       SPLIT-1:0] evt;
  logic                         sweep_dbl;

  ino_edac_ram #(
      .WORDS     (WORDS),
      .DATA_W    (DATA_W),
      .MEM       (MEM_WORK),
      .INST      (0),
      .WRITE_BACK(1),
      .SWEEP     (SWEEP),
      .SPLIT     (SPLIT)
  ) u_edac (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_req),
      .i_we       (i_we),
      .i_addr     (i_addr),
      .i_wdata    (i_wdata),
      .i_free     (i_free),
      .i_sweep_en (i_sweep_en),
      .i_sweep_last (addr_bits(WORDS)'(WORDS - 1)),
      .o_rvalid   (rvalid),
      .o_rdata    (rdata),
      .o_rerr     (rerr),
      .o_evt      (evt),
      .o_sweep_dbl(sweep_dbl)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Reset in the first cycle, free later. The owner keeps to its range and
  // gives free cycles only without a request. The watched address is
  // a constant picked by the solver. The script cuts the RAM write data, and every
  // write, write-backs included, may store its word with one bit flipped,
  // so a stored word never holds more than one flip. With ONCE defined a
  // write may flip a second bit, so words turn uncorrectable, and only the
  // report-once properties are checked.
  logic              first_r = 1'b1;
  logic [ RAM_W-1:0] flip_mask;
  logic [ADDR_W-1:0] watch_addr_r;

  assign flip_mask = (i_flip ? (RAM_W'(1) << i_flip_bit) : '0)
                     ^ (i_flip2 ? (RAM_W'(1) << i_flip_bit2) : '0);

  // The watched address has no reset and no initial value, so it keeps the
  // value the solver gives it at the start
  always_ff @(posedge i_clk) begin
    first_r      <= 1'b0;
    watch_addr_r <= watch_addr_r;
  end

  always_comb begin
    assume (!first_r || !i_rst_n);
    assume (!(i_req && i_free));
    assume (!i_req || int'(i_addr) < WORDS);
    assume (int'(watch_addr_r) < WORDS);
    assume (!i_flip || int'(i_flip_bit) < RAM_W);
    assume (!i_flip2 || int'(i_flip_bit2) < RAM_W);
`ifndef ONCE
    assume (!i_flip2);
`endif
    assume (u_edac.u_ram.i_wdata == (u_edac.ram_wdata ^ flip_mask));
  end

  // ==========================================================================
  // Upsets in the triplicated registers
  // ==========================================================================
  // With UPSET defined the script cuts the D input of every copy of the
  // wrapper's read, held flag and held address registers. Each copy takes
  // the load of its register, except that in a cycle picked by the solver
  // one bit of one copy of one register is flipped. The solver may pick any
  // cycle, and any number of cycles with one flip each, so a single upset at
  // any time is one of the cases. Without UPSET nothing is flipped.
  localparam int READ_W = ADDR_W + 2;
  localparam logic [1:0] UPSET_READ = 2'd0;
  localparam logic [1:0] UPSET_HOLD_VALID = 2'd1;
  localparam logic [1:0] UPSET_HOLD_ADDR = 2'd2;

  logic [READ_W-1:0] upset_mask;
  logic [       2:0] upset_read;
  logic [       2:0] upset_hold_valid;
  logic [       2:0] upset_hold_addr;
  logic              upset_r = 1'b0;
  logic [       1:0] upset_reg_r;
  logic [       1:0] upset_copy_r;

  assign upset_mask = READ_W'(1) << i_upset_bit;

  always_comb begin
    for (int c = 0; c < 3; c++) begin
      upset_read[c]       = i_upset && i_upset_reg == UPSET_READ && i_upset_copy == 2'(c);
      upset_hold_valid[c] = i_upset && i_upset_reg == UPSET_HOLD_VALID && i_upset_copy == 2'(c);
      upset_hold_addr[c]  = i_upset && i_upset_reg == UPSET_HOLD_ADDR && i_upset_copy == 2'(c);
    end
  end

  always_comb begin
`ifdef UPSET
    assume (!i_upset || i_upset_copy < 2'd3);
    assume (!i_upset || (i_upset_reg == UPSET_READ && int'(i_upset_bit) < READ_W)
            || (i_upset_reg == UPSET_HOLD_VALID && i_upset_bit == '0)
            || (i_upset_reg == UPSET_HOLD_ADDR && int'(i_upset_bit) < ADDR_W));
    assume (u_edac.u_read_reg.u_copy_0.i_d
            == (u_edac.u_read_reg.load ^ (upset_read[0] ? upset_mask : '0)));
    assume (u_edac.u_read_reg.u_copy_1.i_d
            == (u_edac.u_read_reg.load ^ (upset_read[1] ? upset_mask : '0)));
    assume (u_edac.u_read_reg.u_copy_2.i_d
            == (u_edac.u_read_reg.load ^ (upset_read[2] ? upset_mask : '0)));
    assume (u_edac.g_hold.u_hold_valid_reg.u_copy_0.i_d
            == (u_edac.g_hold.u_hold_valid_reg.load ^ upset_hold_valid[0]));
    assume (u_edac.g_hold.u_hold_valid_reg.u_copy_1.i_d
            == (u_edac.g_hold.u_hold_valid_reg.load ^ upset_hold_valid[1]));
    assume (u_edac.g_hold.u_hold_valid_reg.u_copy_2.i_d
            == (u_edac.g_hold.u_hold_valid_reg.load ^ upset_hold_valid[2]));
    assume (u_edac.g_hold.u_hold_addr_reg.u_copy_0.i_d
            == (u_edac.g_hold.u_hold_addr_reg.load
                ^ (upset_hold_addr[0] ? upset_mask[ADDR_W-1:0] : '0)));
    assume (u_edac.g_hold.u_hold_addr_reg.u_copy_1.i_d
            == (u_edac.g_hold.u_hold_addr_reg.load
                ^ (upset_hold_addr[1] ? upset_mask[ADDR_W-1:0] : '0)));
    assume (u_edac.g_hold.u_hold_addr_reg.u_copy_2.i_d
            == (u_edac.g_hold.u_hold_addr_reg.load
                ^ (upset_hold_addr[2] ? upset_mask[ADDR_W-1:0] : '0)));
`else
    assume (!i_upset);
`endif
  end

  // A flip in the reset cycle is overwritten by the reset
  always_ff @(posedge i_clk) begin
    upset_r      <= i_rst_n && i_upset;
    upset_reg_r  <= i_upset_reg;
    upset_copy_r <= i_upset_copy;
  end

  // ==========================================================================
  // Reference word
  // ==========================================================================
  // Last owner data written to the watched address, its codeword, and the
  // expected result of an owner read of it two cycles on
  logic              ref_valid_r = 1'b0;
  logic [DATA_W-1:0] ref_data_r;
  logic [ RAM_W-1:0] ref_code;
  logic [       1:0] exp_valid_r = '0;
  logic [DATA_W-1:0] exp_data_r  [2];

  for (genvar p = 0; p < SPLIT; p++) begin : g_ref_enc
    ino_secded_enc #(
        .DATA_W(PART_W)
    ) u_enc (
        .i_data (ref_data_r[p*PART_W+:PART_W]),
        .o_check(ref_code[DATA_W+p*PART_CHECK_W+:PART_CHECK_W])
    );
  end

  assign ref_code[DATA_W-1:0] = ref_data_r;

  logic [ RAM_W-1:0] ref_flip_r;

  always_ff @(posedge i_clk) begin
    if (u_edac.ram_en && u_edac.ram_we && u_edac.ram_addr == watch_addr_r) begin
      ref_flip_r <= flip_mask;
    end
    if (i_req && i_we && i_addr == watch_addr_r) begin
      ref_valid_r <= 1'b1;
      ref_data_r  <= i_wdata;
    end
    exp_valid_r[0] <= i_rst_n && i_req && !i_we && i_addr == watch_addr_r && ref_valid_r;
    exp_valid_r[1] <= i_rst_n && exp_valid_r[0];
    exp_data_r[0]  <= ref_data_r;
    exp_data_r[1]  <= exp_data_r[0];
  end

`ifndef ONCE
  // ==========================================================================
  // Properties
  // ==========================================================================
  logic ram_wb;
  logic ram_walk;

  assign ram_wb   = u_edac.writeback_go;
  assign ram_walk = u_edac.walk_go;

  always_comb begin
    if (!first_r && i_rst_n) begin
      // One access per cycle, and the granted one drives the port. The
      // walker's read is enabled before its wait is known.
      assert ((2'(i_req) + 2'(ram_wb) + 2'(u_edac.walk_ready)) <= 2'd1);
      assert (u_edac.ram_en == (i_req || ram_wb || u_edac.walk_ready));
      assert (!ram_walk || u_edac.walk_ready);
      if (i_req) begin
        assert (u_edac.ram_we == i_we && u_edac.ram_addr == i_addr);
      end
      if (ram_wb) begin
        assert (u_edac.ram_we && u_edac.ram_addr == u_edac.hold_addr_r);
        assert (u_edac.ram_wdata == u_edac.hold_code_r);
      end
      if (u_edac.walk_ready) begin
        assert (!u_edac.ram_we);
      end

      // A write-back to the watched word carries the newest owner data
      if (ram_wb && u_edac.hold_addr_r == watch_addr_r && ref_valid_r) begin
        assert (u_edac.ram_wdata == ref_code);
      end
      if (u_edac.hold_valid_r && u_edac.hold_addr_r == watch_addr_r && ref_valid_r) begin
        assert (u_edac.hold_code_r == ref_code);
      end

      // Read pipeline, strengthening for induction
      if (exp_valid_r[0]) begin
        assert (u_edac.owner_read_r && u_edac.read_addr_r == watch_addr_r);
        assert (ref_valid_r && exp_data_r[0] == ref_data_r);
      end
      if (exp_valid_r[1]) begin
        assert (u_edac.rvalid_r);
      end

      // An owner read of the watched word returns the written data
      if (exp_valid_r[1]) begin
        assert (rvalid && rdata == exp_data_r[1] && rerr == '0);
      end
    end
  end

  // Strengthening for induction, with or without reset: the watched word
  // holds the reference codeword with at most the flip of its last write,
  // and so does a read of it in flight.
  always_comb begin
    if (!first_r && ref_valid_r) begin
      assert ((ref_flip_r & (ref_flip_r - 1'b1)) == '0);
      assert (u_edac.u_ram.mem[watch_addr_r] == (ref_code ^ ref_flip_r));
      if (u_edac.read_valid && u_edac.read_addr_r == watch_addr_r) begin
        assert (u_edac.ram_rdata == (ref_code ^ ref_flip_r));
      end
    end
  end

`ifdef UPSET
  // Strengthening for induction: every copy holds the voted value, but for
  // the copy flipped in the cycle before
  logic [2:0] read_upset_r;
  logic [2:0] hold_valid_upset_r;
  logic [2:0] hold_addr_upset_r;
  logic [2:0] read_agree;
  logic [2:0] hold_valid_agree;
  logic [2:0] hold_addr_agree;

  always_comb begin
    for (int c = 0; c < 3; c++) begin
      read_upset_r[c]       = upset_r && upset_reg_r == UPSET_READ && upset_copy_r == 2'(c);
      hold_valid_upset_r[c] = upset_r && upset_reg_r == UPSET_HOLD_VALID && upset_copy_r == 2'(c);
      hold_addr_upset_r[c]  = upset_r && upset_reg_r == UPSET_HOLD_ADDR && upset_copy_r == 2'(c);
    end
    read_agree[0] = u_edac.u_read_reg.u_copy_0.q_r == u_edac.u_read_reg.vote;
    read_agree[1] = u_edac.u_read_reg.u_copy_1.q_r == u_edac.u_read_reg.vote;
    read_agree[2] = u_edac.u_read_reg.u_copy_2.q_r == u_edac.u_read_reg.vote;
    hold_valid_agree[0] = u_edac.g_hold.u_hold_valid_reg.u_copy_0.q_r == u_edac.hold_valid_r;
    hold_valid_agree[1] = u_edac.g_hold.u_hold_valid_reg.u_copy_1.q_r == u_edac.hold_valid_r;
    hold_valid_agree[2] = u_edac.g_hold.u_hold_valid_reg.u_copy_2.q_r == u_edac.hold_valid_r;
    hold_addr_agree[0] = u_edac.g_hold.u_hold_addr_reg.u_copy_0.q_r == u_edac.hold_addr_r;
    hold_addr_agree[1] = u_edac.g_hold.u_hold_addr_reg.u_copy_1.q_r == u_edac.hold_addr_r;
    hold_addr_agree[2] = u_edac.g_hold.u_hold_addr_reg.u_copy_2.q_r == u_edac.hold_addr_r;
    if (!first_r) begin
      assert ((read_agree | read_upset_r) == 3'b111);
      assert ((hold_valid_agree | hold_valid_upset_r) == 3'b111);
      assert ((hold_addr_agree | hold_addr_upset_r) == 3'b111);
    end
  end
`endif

  // Flips are corrected and written back, and upsets reach the copies
  // while a correction is on its way or held
  always_comb begin
    if (!first_r && i_rst_n) begin
      cover (exp_valid_r[1] && evt[0].valid && !evt[0].dbl);
      cover (ram_wb && u_edac.hold_addr_r == watch_addr_r);
`ifdef UPSET
      cover (u_edac.capture && read_agree != 3'b111);
      cover (ram_wb && u_edac.hold_addr_r == watch_addr_r && hold_addr_agree != 3'b111);
      cover (ram_wb && hold_valid_agree != 3'b111);
`endif
    end
  end
`else
  // ==========================================================================
  // Bad words reported once
  // ==========================================================================
  // The watched address is reported once until the owner writes it. A report
  // holds it unless the owner wrote it in the cycle before. A write clears it
  // for reads issued after the write. An event shows the state as it was
  // when its read was issued, so held_issue_r trails by one cycle. With
  // WORDS equal to HELD_WORDS the table is never full for an address that it
  // does not hold.
  logic held_model_r = 1'b0;
  logic held_issue_r = 1'b0;
  logic wrote_watch_r = 1'b0;
  logic wrote_watch;
  logic report_watch;
  logic held_rtl;

  assign wrote_watch = i_req && i_we && (i_addr == watch_addr_r);

  always_comb begin
    report_watch = 1'b0;
    for (int p = 0; p < SPLIT; p++) begin
      report_watch |= evt[p].valid && evt[p].dbl && (evt[p].addr == EVT_ADDR_W'(watch_addr_r));
    end
    held_rtl = 1'b0;
    for (int e = 0; e < u_edac.HELD_WORDS; e++) begin
      held_rtl |= u_edac.g_report_once.held_valid_r[e]
                  && (u_edac.g_report_once.held_addr_r[e] == watch_addr_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_model_r  <= 1'b0;
      held_issue_r  <= 1'b0;
      wrote_watch_r <= 1'b0;
    end else begin
      wrote_watch_r <= wrote_watch;
      held_issue_r  <= held_model_r || report_watch;
      if (wrote_watch) begin
        held_model_r <= 1'b0;
      end else if (report_watch && !wrote_watch_r) begin
        held_model_r <= 1'b1;
      end
    end
  end

  always_comb begin
    if (!first_r && i_rst_n) begin
      // An uncorrectable read of the watched word is reported exactly when
      // the word is not held
      for (int p = 0; p < SPLIT; p++) begin
        if (u_edac.evt_r[p].addr == EVT_ADDR_W'(watch_addr_r)) begin
          assert ((evt[p].valid && evt[p].dbl)
                  == (u_edac.evt_r[p].valid && u_edac.evt_r[p].dbl && !held_issue_r));
        end
      end

      // Strengthening for induction: the table holds the watched address
      // as the reference does, but for a clear that is one cycle late
      assert (held_model_r
              == (held_rtl && !(u_edac.g_report_once.owner_write_r
                                && u_edac.read_addr_r == watch_addr_r)));
      for (int p = 0; p < SPLIT; p++) begin
        if (u_edac.evt_r[p].valid) begin
          assert (u_edac.evt_r[p].addr == EVT_ADDR_W'(u_edac.g_report_once.evt_addr_r));
        end
      end
      for (int e = 0; e < u_edac.HELD_WORDS; e++) begin
        for (int f = e + 1; f < u_edac.HELD_WORDS; f++) begin
          assert (!(u_edac.g_report_once.held_valid_r[e] && u_edac.g_report_once.held_valid_r[f]
                    && (u_edac.g_report_once.held_addr_r[e]
                        == u_edac.g_report_once.held_addr_r[f])));
        end
      end
      cover (report_watch && (|u_edac.g_report_once.held_valid_r));
    end
  end
`endif

endmodule
