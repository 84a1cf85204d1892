// ============================================================================
// ino_table_ram.sv : double-copy ingest table with commit and copy
// ============================================================================

module ino_table_ram
  import ino_pkg::*;
#(
    parameter  int      ENTRIES   = 64,
    parameter  int      DATA_W    = BANDMAP_W,
    parameter  mem_id_e MEM       = MEM_BANDMAP,
    parameter  bit      IDENTITY  = 1'b0,
    parameter  bit      CHECK     = 1'b0,
    parameter  bit      EARLY_RD  = 1'b0,
    parameter  int      IN_BANDS  = 256,
    localparam int      RAM_WORDS = ENTRIES,
    localparam int      AW        = (RAM_WORDS > 1) ? $clog2(RAM_WORDS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Owner reads of the active copy
    input  logic              i_rd,
    input  logic [    AW-1:0] i_rd_addr,
    input  logic              i_rd_nxt,
    input  logic [    AW-1:0] i_rd_addr_nxt,
    output logic              o_rd_valid,
    output logic [DATA_W-1:0] o_rd_data,
    output logic              o_rd_err,

    // Copy swap point and commit
    input  logic i_line_start,
    input  logic i_line_start_nxt,
    output logic o_swap,
    input  logic i_commit,

    // Host window on the shadow copy
    input  host_req_t i_host,
    output host_rsp_t o_host,

    // Status
    output logic            o_ready,
    output logic            o_busy,
    output logic            o_refused,
    output logic            o_refuse,
    output logic            o_err,
    output edac_evt_t [1:0] o_evt
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int CNT_W = AW + 1;
  localparam int END_W = 10;

  typedef enum logic [2:0] {
    ST_SWEEP   = 3'd0,
    ST_IDLE    = 3'd1,
    ST_CHECK   = 3'd2,
    ST_PENDING = 3'd3,
    ST_COPY    = 3'd4
  } state_e;

  // ==========================================================================
  // Declarations
  // ==========================================================================
  state_e                      state_r;
  state_e                      state_nxt;

  logic                        active_q;
  logic                        active_now;
  logic                        swap_now;
  logic                        swap_nxt;
  logic      [            1:0] act_sel_r;

  logic      [         AW-1:0] sweep_addr_r;
  logic                        sweep_last;

  logic                        own_go;
  logic      [            1:0] own_v_r;
  logic      [            1:0] own_ram_r;

  logic                        chk_go;
  logic      [         AW-1:0] chk_addr_r;
  logic                        chk_issued_r;
  logic      [            1:0] chk_v_r;
  logic      [            1:0] chk_ram_r;
  logic      [      CNT_W-1:0] chk_count_r;
  logic      [      END_W-1:0] chk_prev_end_r;
  logic                        chk_fail_r;
  logic                        chk_done;
  logic                        chk_fail_final;
  logic                        chk_entry_ok;
  logic                        chk_entry_err;
  logic      [  BANDMAP_W-1:0] chk_data;
  logic      [      END_W-1:0] chk_end;

  logic                        cp_go;
  logic      [         AW-1:0] cp_addr_r;
  logic                        cp_issued_r;
  logic      [            1:0] cp_v_r;
  logic      [         AW-1:0] cp_addr_p1_r;
  logic      [         AW-1:0] cp_addr_p2_r;
  logic                        cp_wr_v_r;
  logic      [     DATA_W-1:0] cp_wr_data_r;
  logic      [      CNT_W-1:0] cp_wr_count_r;
  logic                        cp_done;

  logic      [AXIL_ADDR_W-3:0] host_word;
  logic                        host_in_range;
  logic                        host_refuse;
  logic                        hst_pend_r;
  logic                        hst_we_r;
  logic      [         AW-1:0] hst_addr_r;
  logic      [     DATA_W-1:0] hst_wdata_r;
  logic                        hst_go;
  logic      [            1:0] hst_v_r;
  logic      [            1:0] hst_we_p_r;
  logic      [            1:0] hst_ram_r;
  logic                        rej_r;
  host_rsp_t                   rsp_r;

  logic                        refused_r;
  logic                        refuse_r;
  logic                        err_r;
  logic                        err_set;

  logic      [            1:0] ram_req;
  logic      [            1:0] ram_we;
  logic      [         AW-1:0] ram_addr       [2];
  logic      [     DATA_W-1:0] ram_wdata      [2];
  logic      [            1:0] ram_rvalid;
  logic      [     DATA_W-1:0] ram_rdata      [2];
  logic      [            1:0] ram_rerr;
  logic      [            1:0] ram_sweep_dbl;
  logic      [            2:0] ram_users      [2];

  // ==========================================================================
  // Active copy select
  // ==========================================================================
  // Kept triplicated, so an upset never swaps the tables.
  assign swap_now   = (state_r == ST_PENDING) && i_line_start;
  assign active_now = active_q ^ swap_now;

  ino_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_active (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (swap_now),
      .i_d    (~active_q),
      .o_q    (active_q)
  );

  // Per-copy selects
  // Plain flops loaded with the active copy of the next cycle, from the vote
  // and the swap that the next state and line start will make. They keep the
  // vote and the swap off the RAM request and address paths. An upset in one
  // lasts a single cycle, as in the registered write enables.
  assign swap_nxt = (state_nxt == ST_PENDING) && i_line_start_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_sel_r <= 2'b01;
    end else begin
      act_sel_r[0] <= !(active_now ^ swap_nxt);
      act_sel_r[1] <= active_now ^ swap_nxt;
    end
  end

  // ==========================================================================
  // Reset sweep
  // ==========================================================================
  assign sweep_last = (sweep_addr_r == AW'(RAM_WORDS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_addr_r <= '0;
    end else if (state_r == ST_SWEEP) begin
      sweep_addr_r <= sweep_addr_r + AW'(1);
    end
  end

  // ==========================================================================
  // Access selection
  // ==========================================================================
  // Host, check and copy reads are decided a cycle ahead, from next state.
  // Only the owner read is taken as it comes, and a copy read yields to it.
  logic hst_go_r;
  logic chk_go_r;
  logic cp_pre_r;

  assign own_go = i_rd && (state_r != ST_SWEEP);
  assign hst_go = hst_go_r;
  assign chk_go = chk_go_r;
  assign cp_go  = cp_pre_r && !i_rd;

  // ==========================================================================
  // Registered writes
  // ==========================================================================
  // Write enables and addresses are decoded from the next state. Writes never
  // meet a swap, because the table leaves IDLE before it can be PENDING.
  logic               sweep_nxt;
  logic [AW-1:0]      sweep_addr_nxt;
  logic               hst_pend_nxt;
  logic               hst_we_nxt;
  logic [AW-1:0]      hst_addr_nxt;
  logic               hst_wr_nxt;
  logic               shadow_nxt;
  logic [1:0]         wr_nxt;
  logic [1:0]         wr_r;
  logic               wr_sweep_r;
  logic               wr_copy_r;
  logic [AW-1:0]      wr_addr_r;
  logic [AW-1:0]      wr_addr_nxt;
  logic [DATA_W-1:0]  wr_data;

  always_comb begin
    sweep_nxt      = (state_nxt == ST_SWEEP);
    sweep_addr_nxt = (state_r == ST_SWEEP) ? sweep_addr_r + AW'(1) : sweep_addr_r;
    hst_pend_nxt   = (i_host.req && !host_refuse) || (hst_pend_r && !hst_go);
    hst_we_nxt     = i_host.req ? i_host.we : hst_we_r;
    hst_addr_nxt   = i_host.req ? AW'(host_word) : hst_addr_r;
    hst_wr_nxt     = hst_pend_nxt && !cp_v_r[1] && hst_we_nxt;
    shadow_nxt     = ~(active_q ^ swap_now);
    for (int j = 0; j < 2; j++) begin
      wr_nxt[j] = sweep_nxt || ((1'(j) == shadow_nxt) && (cp_v_r[1] || hst_wr_nxt));
    end
    if (sweep_nxt) begin
      wr_addr_nxt = sweep_addr_nxt;
    end else if (cp_v_r[1]) begin
      wr_addr_nxt = cp_addr_p2_r;
    end else begin
      wr_addr_nxt = hst_addr_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_r       <= '1;
      wr_sweep_r <= 1'b1;
      wr_copy_r  <= 1'b0;
      wr_addr_r  <= '0;
    end else begin
      wr_r       <= wr_nxt;
      wr_sweep_r <= sweep_nxt;
      wr_copy_r  <= cp_v_r[1];
      wr_addr_r  <= wr_addr_nxt;
    end
  end

  always_comb begin
    if (wr_sweep_r) begin
      wr_data = IDENTITY ? DATA_W'(wr_addr_r) : '0;
    end else if (wr_copy_r) begin
      wr_data = cp_wr_data_r;
    end else begin
      wr_data = hst_wdata_r;
    end
  end

  // ==========================================================================
  // Port registers
  // ==========================================================================
  // Request and address of each copy for every access but the owner read,
  // from next state. The owner read takes the port of the active copy, so
  // the RAM request and address come from flops and one gate. With EARLY_RD
  // the owner gives its read a cycle ahead too, and the port registers hold
  // it as well.
  logic          chk_issued_nxt;
  logic [AW-1:0] chk_addr_nxt;
  logic          cp_issued_nxt;
  logic [AW-1:0] cp_addr_nxt;
  logic          hst_go_nxt;
  logic          chk_go_nxt;
  logic          cp_pre_nxt;
  logic          active_nxt;
  logic          own_nxt;
  logic          shd_read_nxt;
  logic [AW-1:0] shd_addr_nxt;
  logic [   1:0] port_req_nxt;
  logic [AW-1:0] port_addr_nxt  [2];
  logic [   1:0] port_req_r;
  logic [AW-1:0] port_addr_r    [2];
  logic [   1:0] own_hit;

  always_comb begin
    chk_issued_nxt = chk_issued_r;
    chk_addr_nxt   = chk_addr_r;
    if (state_r != ST_CHECK) begin
      chk_issued_nxt = 1'b0;
      chk_addr_nxt   = '0;
    end else if (chk_go) begin
      chk_issued_nxt = (chk_addr_r == AW'(ENTRIES - 1));
      chk_addr_nxt   = chk_addr_r + AW'(1);
    end

    cp_issued_nxt = cp_issued_r;
    cp_addr_nxt   = cp_addr_r;
    if (state_r != ST_COPY) begin
      cp_issued_nxt = 1'b0;
      cp_addr_nxt   = '0;
    end else if (cp_go) begin
      cp_issued_nxt = (cp_addr_r == AW'(ENTRIES - 1));
      cp_addr_nxt   = cp_addr_r + AW'(1);
    end

    hst_go_nxt   = hst_pend_nxt && !cp_v_r[1];
    chk_go_nxt   = (state_nxt == ST_CHECK) && !chk_issued_nxt && !hst_pend_nxt;
    cp_pre_nxt   = (state_nxt == ST_COPY) && !cp_issued_nxt && !hst_pend_nxt;
    active_nxt   = active_now ^ swap_nxt;
    own_nxt      = EARLY_RD && i_rd_nxt && (state_nxt != ST_SWEEP);
    shd_read_nxt = (hst_go_nxt && !hst_we_nxt) || chk_go_nxt;
    shd_addr_nxt = chk_go_nxt ? chk_addr_nxt : hst_addr_nxt;

    for (int j = 0; j < 2; j++) begin
      if (1'(j) == active_nxt) begin
        port_req_nxt[j]  = wr_nxt[j] || cp_pre_nxt || own_nxt;
        port_addr_nxt[j] = own_nxt ? i_rd_addr_nxt : (cp_pre_nxt ? cp_addr_nxt : wr_addr_nxt);
      end else begin
        port_req_nxt[j]  = wr_nxt[j] || shd_read_nxt;
        port_addr_nxt[j] = shd_read_nxt ? shd_addr_nxt : wr_addr_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hst_go_r    <= 1'b0;
      chk_go_r    <= 1'b0;
      cp_pre_r    <= 1'b0;
      port_req_r  <= '1;
      port_addr_r <= '{default: '0};
    end else begin
      hst_go_r    <= hst_go_nxt;
      chk_go_r    <= chk_go_nxt;
      cp_pre_r    <= cp_pre_nxt;
      port_req_r  <= port_req_nxt;
      port_addr_r <= port_addr_nxt;
    end
  end

  // ==========================================================================
  // Access mux
  // ==========================================================================
  always_comb begin
    for (int j = 0; j < 2; j++) begin
      own_hit[j]   = !EARLY_RD && own_go && act_sel_r[j];
      ram_req[j]   = port_req_r[j] || own_hit[j];
      ram_addr[j]  = own_hit[j] ? i_rd_addr : port_addr_r[j];
      ram_we[j]    = wr_r[j];
      ram_wdata[j] = wr_data;
      if (act_sel_r[j]) begin
        ram_users[j] = 3'(wr_r[j]) + 3'(own_go) + 3'(cp_go);
      end else begin
        ram_users[j] = 3'(wr_r[j]) + 3'(hst_go && !hst_we_r) + 3'(chk_go);
      end
    end
  end

  // ==========================================================================
  // Copies
  // ==========================================================================
  for (genvar j = 0; j < 2; j++) begin : g_copy
    edac_evt_t [0:0] evt;

    ino_edac_ram #(
        .WORDS     (RAM_WORDS),
        .DATA_W    (DATA_W),
        .MEM       (MEM),
        .INST      (j),
        .WRITE_BACK(1),
        .SWEEP     (1),
        .SPLIT     (1)
    ) u_edac (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (ram_req[j]),
        .i_we       (ram_we[j]),
        .i_addr     (ram_addr[j]),
        .i_wdata    (ram_wdata[j]),
        .i_free     (!ram_req[j]),
        .i_sweep_en (state_r != ST_SWEEP),
        .o_rvalid   (ram_rvalid[j]),
        .o_rdata    (ram_rdata[j]),
        .o_rerr     (ram_rerr[j]),
        .o_evt      (evt),
        .o_sweep_dbl(ram_sweep_dbl[j])
    );

    assign o_evt[j] = evt[0];
  end

  // ==========================================================================
  // Read tags
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_v_r <= '0;
      chk_v_r <= '0;
      cp_v_r  <= '0;
      hst_v_r <= '0;
    end else begin
      own_v_r <= {own_v_r[0], own_go};
      chk_v_r <= {chk_v_r[0], chk_go};
      cp_v_r  <= {cp_v_r[0], cp_go};
      hst_v_r <= {hst_v_r[0], hst_go};
    end
  end

  always_ff @(posedge i_clk) begin
    own_ram_r    <= {own_ram_r[0], active_now};
    chk_ram_r    <= {chk_ram_r[0], ~active_now};
    hst_ram_r    <= {hst_ram_r[0], ~active_now};
    hst_we_p_r   <= {hst_we_p_r[0], hst_we_r};
    cp_addr_p1_r <= cp_addr_r;
    cp_addr_p2_r <= cp_addr_p1_r;
  end

  // ==========================================================================
  // Owner read data
  // ==========================================================================
  assign o_rd_valid = own_v_r[1];
  assign o_rd_data = ram_rdata[own_ram_r[1]];
  assign o_rd_err = own_v_r[1] && ram_rerr[own_ram_r[1]];

  // ==========================================================================
  // Commit check
  // ==========================================================================
  // Runs are checked in order: each must start at or after the end of the
  // previous one and end inside the input bands.
  assign chk_data = ram_rdata[chk_ram_r[1]][BANDMAP_W-1:0];
  assign chk_end = END_W'(chk_data[7:0]) + END_W'(chk_data[9:8]) + END_W'(1);
  assign chk_entry_err = ram_rerr[chk_ram_r[1]];
  assign chk_entry_ok   = !chk_entry_err
                       && (chk_end <= END_W'(IN_BANDS))
                       && ((chk_count_r == '0) || (END_W'(chk_data[7:0]) >= chk_prev_end_r));
  assign chk_done = chk_v_r[1] && (chk_count_r == CNT_W'(ENTRIES - 1));
  assign chk_fail_final = chk_fail_r || !chk_entry_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_addr_r   <= '0;
      chk_issued_r <= 1'b0;
    end else begin
      chk_addr_r   <= chk_addr_nxt;
      chk_issued_r <= chk_issued_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_count_r    <= '0;
      chk_prev_end_r <= '0;
      chk_fail_r     <= 1'b0;
    end else if (state_r != ST_CHECK) begin
      chk_count_r    <= '0;
      chk_prev_end_r <= '0;
      chk_fail_r     <= 1'b0;
    end else begin
      if (chk_v_r[1]) begin
        chk_count_r    <= chk_count_r + CNT_W'(1);
        chk_prev_end_r <= chk_end;
        chk_fail_r     <= chk_fail_final;
      end
    end
  end

  // ==========================================================================
  // Background copy
  // ==========================================================================
  assign cp_done = cp_wr_v_r && (cp_wr_count_r == CNT_W'(ENTRIES - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cp_addr_r     <= '0;
      cp_issued_r   <= 1'b0;
      cp_wr_v_r     <= 1'b0;
      cp_wr_count_r <= '0;
    end else begin
      cp_wr_v_r   <= cp_v_r[1];
      cp_addr_r   <= cp_addr_nxt;
      cp_issued_r <= cp_issued_nxt;
      if (state_r != ST_COPY) begin
        cp_wr_count_r <= '0;
      end else begin
        if (cp_wr_v_r) begin
          cp_wr_count_r <= cp_wr_count_r + CNT_W'(1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    cp_wr_data_r <= ram_rdata[active_q];
  end

  // ==========================================================================
  // Host window
  // ==========================================================================
  assign host_word = i_host.addr[AXIL_ADDR_W-1:2];
  assign host_in_range = (host_word < (AXIL_ADDR_W - 2)'(ENTRIES)) && (i_host.addr[1:0] == 2'b00);
  assign host_refuse   = !host_in_range
                      || (state_r == ST_SWEEP)
                      || (i_host.we && (state_r != ST_IDLE))
                      || (i_host.we && i_commit);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hst_pend_r <= 1'b0;
      rej_r      <= 1'b0;
    end else begin
      rej_r <= i_host.req && host_refuse;
      if (i_host.req && !host_refuse) begin
        hst_pend_r <= 1'b1;
      end else if (hst_go) begin
        hst_pend_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_host.req) begin
      hst_we_r    <= i_host.we;
      hst_addr_r  <= AW'(host_word);
      hst_wdata_r <= i_host.wdata[DATA_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r <= '0;
    end else begin
      rsp_r <= '0;
      if (rej_r) begin
        rsp_r.ack <= 1'b1;
        rsp_r.err <= 1'b1;
      end else if (hst_v_r[1]) begin
        rsp_r.ack <= 1'b1;
        if (!hst_we_p_r[1]) begin
          rsp_r.err   <= ram_rerr[hst_ram_r[1]];
          rsp_r.rdata <= AXIL_DATA_W'(ram_rdata[hst_ram_r[1]]);
        end
      end
    end
  end

  assign o_host = rsp_r;

  // ==========================================================================
  // State
  // ==========================================================================
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ST_SWEEP: begin
        if (sweep_last) state_nxt = ST_IDLE;
      end
      ST_IDLE: begin
        if (i_commit) state_nxt = CHECK ? ST_CHECK : ST_PENDING;
      end
      ST_CHECK: begin
        if (chk_done) state_nxt = chk_fail_final ? ST_IDLE : ST_PENDING;
      end
      ST_PENDING: begin
        if (swap_now) state_nxt = ST_COPY;
      end
      ST_COPY: begin
        if (cp_done) state_nxt = ST_IDLE;
      end
      default: state_nxt = ST_SWEEP;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_SWEEP;
    end else begin
      state_r <= state_nxt;
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================
  assign err_set = o_rd_err
                || (cp_v_r[1] && ram_rerr[active_q])
                || (chk_v_r[1] && chk_entry_err)
                || (hst_v_r[1] && !hst_we_p_r[1] && ram_rerr[hst_ram_r[1]])
                || (|ram_sweep_dbl);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refused_r <= 1'b0;
      refuse_r  <= 1'b0;
      err_r     <= 1'b0;
    end else begin
      if (err_set) begin
        err_r <= 1'b1;
      end else if (i_commit && (state_r == ST_IDLE)) begin
        err_r <= 1'b0;
      end

      if (CHECK) begin
        if (i_commit && (state_r != ST_IDLE)) begin
          refused_r <= 1'b1;
        end else if (chk_done) begin
          refused_r <= chk_fail_final;
        end
        refuse_r <= (i_commit && (state_r != ST_IDLE)) || (chk_done && chk_fail_final);
      end
    end
  end

  assign o_ready   = (state_r != ST_SWEEP);
  assign o_busy    = (state_r != ST_IDLE);
  assign o_refused = refused_r;
  assign o_refuse  = refuse_r;
  assign o_err     = err_r;
  assign o_swap    = swap_now;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  for (genvar j = 0; j < 2; j++) begin : g_chk_port
    a_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_users[j] <= 3'd1)
    else $error("table copy %0d: two accesses in one cycle", j);
  end

  for (genvar j = 0; j < 2; j++) begin : g_check_write
    a_write_decode :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_r[j] == ((state_r == ST_SWEEP)
                  || ((j != int'(active_now)) && (cp_wr_v_r || (hst_go && hst_we_r)))));
  end

  // Port registers against the requests decoded in the cycle itself
  logic [1:0] ref_req;
  logic [AW-1:0] ref_addr[2];

  always_comb begin
    for (int j = 0; j < 2; j++) begin
      if (act_sel_r[j]) begin
        ref_req[j]  = wr_r[j] || own_go || cp_go;
        ref_addr[j] = own_go ? i_rd_addr : (cp_go ? cp_addr_r : wr_addr_r);
      end else begin
        ref_req[j]  = wr_r[j] || (hst_go && !hst_we_r) || chk_go;
        ref_addr[j] = chk_go ? chk_addr_r : ((hst_go && !hst_we_r) ? hst_addr_r : wr_addr_r);
      end
    end
  end

  a_go_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hst_go_r == (hst_pend_r && !cp_wr_v_r)
    && chk_go_r == ((state_r == ST_CHECK) && !chk_issued_r && !hst_pend_r)
    && cp_pre_r == ((state_r == ST_COPY) && !cp_issued_r && !hst_pend_r))
  else $error("early access decision differs from the state");

  for (genvar j = 0; j < 2; j++) begin : g_check_port
    a_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_req[j] == ref_req[j] && (!ram_req[j] || ram_addr[j] == ref_addr[j]))
    else $error("table copy %0d: port register differs from the request", j);
  end

  if (!EARLY_RD) begin : g_late_rd
    a_no_early_rd :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_rd_nxt && i_rd_addr_nxt == '0)
    else $error("early owner read given to a table that takes it late");
  end

  a_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) act_sel_r == {active_now, !active_now})
  else $error("copy select differs from the active copy");

  a_rd_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd |-> o_ready)
  else $error("owner read before the reset sweep ended");

  a_rd_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_valid |-> ram_rvalid[own_ram_r[1]])
  else $error("owner read data missing");

  a_host_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_host.req |-> !hst_pend_r && !hst_v_r[0] && !hst_v_r[1])
  else $error("host request while one is in flight");

  a_rd_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd |-> (int'(i_rd_addr) < ENTRIES))
  else $error("owner read out of range");
`endif

endmodule
