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

  // Triplicated control, one register per group
  typedef struct packed {
    state_e        state;
    logic [AW-1:0] sweep_addr;
  } ctl_t;

  typedef struct packed {
    logic [1:0]         act_sel;
    logic [1:0]         wr;
    logic               wr_sweep;
    logic               wr_copy;
    logic [AW-1:0]      wr_addr;
    logic [1:0]         req;
    logic [1:0][AW-1:0] addr;
  } port_t;

  typedef struct packed {
    logic              pre;
    logic              issued;
    logic [AW-1:0]     addr;
    logic [1:0]        v;
    logic [AW-1:0]     addr_p1;
    logic [AW-1:0]     addr_p2;
    logic              wr_v;
    logic [CNT_W-1:0]  wr_count;
    logic [DATA_W-1:0] wr_data;
  } copy_t;

  typedef struct packed {
    logic              pend;
    logic              go;
    logic              we;
    logic [AW-1:0]     addr;
    logic [DATA_W-1:0] wdata;
  } host_t;

  typedef struct packed {
    logic [1:0] v;
    logic [1:0] ram;
  } own_tag_t;

  localparam ctl_t CTL_RESET = '{state: ST_SWEEP, sweep_addr: '0};
  localparam port_t PORT_RESET = '{
      act_sel: 2'b01,
      wr: 2'b11,
      wr_sweep: 1'b1,
      wr_copy: 1'b0,
      wr_addr: '0,
      req: 2'b11,
      addr: '0
  };

  // ==========================================================================
  // Declarations
  // ==========================================================================
  state_e                      state_nxt;
  ctl_t                        ctl_nxt;
  ctl_t                        ctl_r;
  port_t                       port_nxt;
  port_t                       port_r;
  copy_t                       cp_nxt;
  copy_t                       cp_r;
  host_t                       hst_nxt;
  host_t                       hst_r;
  own_tag_t                    own_tag_nxt;
  own_tag_t                    own_tag_r;

  logic                        active_q;
  logic                        active_now;
  logic                        swap_now;
  logic                        swap_nxt;

  logic                        sweep_last;

  logic                        own_go;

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
  logic                        cp_done;

  logic      [AXIL_ADDR_W-3:0] host_word;
  logic                        host_in_range;
  logic                        host_refuse;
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
  assign swap_now   = (ctl_r.state == ST_PENDING) && i_line_start;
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
  // Loaded into the port register with the active copy of the next cycle,
  // from the vote and the swap that the next state and line start will make.
  // This keeps the swap off the RAM request and address paths.
  assign swap_nxt   = (state_nxt == ST_PENDING) && i_line_start_nxt;

  // ==========================================================================
  // Reset sweep
  // ==========================================================================
  assign sweep_last = (ctl_r.sweep_addr == AW'(RAM_WORDS - 1));

  // ==========================================================================
  // Access selection
  // ==========================================================================
  // Host, check and copy reads are decided a cycle ahead, from next state.
  // Only the owner read is taken as it comes, and a copy read yields to it.
  logic chk_go_r;

  assign own_go = i_rd && (ctl_r.state != ST_SWEEP);
  assign hst_go = hst_r.go;
  assign chk_go = chk_go_r;
  assign cp_go  = cp_r.pre && !i_rd;

  // ==========================================================================
  // Registered writes
  // ==========================================================================
  // Write enables and addresses are decoded from the next state. Writes never
  // meet a swap, because the table leaves IDLE before it can be PENDING.
  logic              sweep_nxt;
  logic [    AW-1:0] sweep_addr_nxt;
  logic              hst_pend_nxt;
  logic              hst_we_nxt;
  logic [    AW-1:0] hst_addr_nxt;
  logic [DATA_W-1:0] hst_wdata_nxt;
  logic              hst_wr_nxt;
  logic              shadow_nxt;
  logic [       1:0] wr_nxt;
  logic [    AW-1:0] wr_addr_nxt;
  logic [DATA_W-1:0] wr_data;

  always_comb begin
    sweep_nxt      = (state_nxt == ST_SWEEP);
    sweep_addr_nxt = (ctl_r.state == ST_SWEEP) ? ctl_r.sweep_addr + AW'(1) : ctl_r.sweep_addr;
    hst_pend_nxt   = (i_host.req && !host_refuse) || (hst_r.pend && !hst_go);
    hst_we_nxt     = i_host.req ? i_host.we : hst_r.we;
    hst_addr_nxt   = i_host.req ? AW'(host_word) : hst_r.addr;
    hst_wdata_nxt  = i_host.req ? i_host.wdata[DATA_W-1:0] : hst_r.wdata;
    hst_wr_nxt     = hst_pend_nxt && !cp_r.v[1] && hst_we_nxt;
    shadow_nxt     = ~(active_q ^ swap_now);
    for (int j = 0; j < 2; j++) begin
      wr_nxt[j] = sweep_nxt || ((1'(j) == shadow_nxt) && (cp_r.v[1] || hst_wr_nxt));
    end
    if (sweep_nxt) begin
      wr_addr_nxt = sweep_addr_nxt;
    end else if (cp_r.v[1]) begin
      wr_addr_nxt = cp_r.addr_p2;
    end else begin
      wr_addr_nxt = hst_addr_nxt;
    end
  end

  always_comb begin
    if (port_r.wr_sweep) begin
      wr_data = IDENTITY ? DATA_W'(port_r.wr_addr) : '0;
    end else if (port_r.wr_copy) begin
      wr_data = cp_r.wr_data;
    end else begin
      wr_data = hst_r.wdata;
    end
  end

  // ==========================================================================
  // Port registers
  // ==========================================================================
  // Request and address of each copy for every access but the owner read,
  // from next state. The owner read takes the port of the active copy, so
  // the RAM request and address come from the vote and one gate. With
  // EARLY_RD the owner gives its read a cycle ahead too, and the port
  // registers hold it as well.
  // The selects, write enables, write data selects and port registers are
  // triplicated, so that an upset never directs a write to the active copy or
  // to a wrong word, where SECDED could not see it.
  logic                  chk_issued_nxt;
  logic [AW-1:0]         chk_addr_nxt;
  logic                  cp_issued_nxt;
  logic [AW-1:0]         cp_addr_nxt;
  logic                  hst_go_nxt;
  logic                  chk_go_nxt;
  logic                  cp_pre_nxt;
  logic                  active_nxt;
  logic                  own_nxt;
  logic                  shd_read_nxt;
  logic [AW-1:0]         shd_addr_nxt;
  logic [   1:0]         port_req_nxt;
  logic [   1:0][AW-1:0] port_addr_nxt;
  logic [   1:0]         own_hit;

  always_comb begin
    chk_issued_nxt = chk_issued_r;
    chk_addr_nxt   = chk_addr_r;
    if (ctl_r.state != ST_CHECK) begin
      chk_issued_nxt = 1'b0;
      chk_addr_nxt   = '0;
    end else if (chk_go) begin
      chk_issued_nxt = (chk_addr_r == AW'(ENTRIES - 1));
      chk_addr_nxt   = chk_addr_r + AW'(1);
    end

    cp_issued_nxt = cp_r.issued;
    cp_addr_nxt   = cp_r.addr;
    if (ctl_r.state != ST_COPY) begin
      cp_issued_nxt = 1'b0;
      cp_addr_nxt   = '0;
    end else if (cp_go) begin
      cp_issued_nxt = (cp_r.addr == AW'(ENTRIES - 1));
      cp_addr_nxt   = cp_r.addr + AW'(1);
    end

    hst_go_nxt   = hst_pend_nxt && !cp_r.v[1];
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

  always_comb begin
    port_nxt.act_sel  = {active_nxt, !active_nxt};
    port_nxt.wr       = wr_nxt;
    port_nxt.wr_sweep = sweep_nxt;
    port_nxt.wr_copy  = cp_r.v[1];
    port_nxt.wr_addr  = wr_addr_nxt;
    port_nxt.req      = port_req_nxt;
    port_nxt.addr     = port_addr_nxt;
  end

  ino_tmr_reg #(
      .WIDTH      ($bits(port_t)),
      .RESET_VALUE(PORT_RESET)
  ) u_port_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (port_nxt),
      .o_q    (port_r)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_go_r <= 1'b0;
    end else begin
      chk_go_r <= chk_go_nxt;
    end
  end

  // ==========================================================================
  // Access mux
  // ==========================================================================
  always_comb begin
    for (int j = 0; j < 2; j++) begin
      own_hit[j]   = !EARLY_RD && own_go && port_r.act_sel[j];
      ram_req[j]   = port_r.req[j] || own_hit[j];
      ram_addr[j]  = own_hit[j] ? i_rd_addr : port_r.addr[j];
      ram_we[j]    = port_r.wr[j];
      ram_wdata[j] = wr_data;
      if (port_r.act_sel[j]) begin
        ram_users[j] = 3'(port_r.wr[j]) + 3'(own_go) + 3'(cp_go);
      end else begin
        ram_users[j] = 3'(port_r.wr[j]) + 3'(hst_go && !hst_r.we) + 3'(chk_go);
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
        .i_sweep_en (ctl_r.state != ST_SWEEP),
        .i_sweep_last (addr_bits(RAM_WORDS)'(RAM_WORDS - 1)),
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
  // Owner reads are triplicated, and check and host reads are not. A wrong
  // check read can only refuse a valid map, which the host sees, and a wrong
  // host read only changes its response.
  assign own_tag_nxt = '{v: {own_tag_r.v[0], own_go}, ram: {own_tag_r.ram[0], active_now}};

  ino_tmr_reg #(
      .WIDTH      ($bits(own_tag_t)),
      .RESET_VALUE('0)
  ) u_own_tag_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (own_tag_nxt),
      .o_q    (own_tag_r)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_v_r <= '0;
      hst_v_r <= '0;
    end else begin
      chk_v_r <= {chk_v_r[0], chk_go};
      hst_v_r <= {hst_v_r[0], hst_go};
    end
  end

  always_ff @(posedge i_clk) begin
    chk_ram_r  <= {chk_ram_r[0], ~active_now};
    hst_ram_r  <= {hst_ram_r[0], ~active_now};
    hst_we_p_r <= {hst_we_p_r[0], hst_r.we};
  end

  // ==========================================================================
  // Owner read data
  // ==========================================================================
  assign o_rd_valid = own_tag_r.v[1];
  assign o_rd_data = ram_rdata[own_tag_r.ram[1]];
  assign o_rd_err = own_tag_r.v[1] && ram_rerr[own_tag_r.ram[1]];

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
    end else if (ctl_r.state != ST_CHECK) begin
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
  assign cp_done = cp_r.wr_v && (cp_r.wr_count == CNT_W'(ENTRIES - 1));

  // The copy's addresses, read tags and data are triplicated, because an
  // upset in one would write a wrong word into the shadow copy.
  always_comb begin
    cp_nxt.pre     = cp_pre_nxt;
    cp_nxt.issued  = cp_issued_nxt;
    cp_nxt.addr    = cp_addr_nxt;
    cp_nxt.v       = {cp_r.v[0], cp_go};
    cp_nxt.addr_p1 = cp_r.addr;
    cp_nxt.addr_p2 = cp_r.addr_p1;
    cp_nxt.wr_v    = cp_r.v[1];
    cp_nxt.wr_data = cp_r.v[1] ? ram_rdata[active_q] : cp_r.wr_data;
    if (ctl_r.state != ST_COPY) begin
      cp_nxt.wr_count = '0;
    end else if (cp_r.wr_v) begin
      cp_nxt.wr_count = cp_r.wr_count + CNT_W'(1);
    end else begin
      cp_nxt.wr_count = cp_r.wr_count;
    end
  end

  ino_tmr_reg #(
      .WIDTH      ($bits(copy_t)),
      .RESET_VALUE('0)
  ) u_copy_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (cp_nxt),
      .o_q    (cp_r)
  );

  // ==========================================================================
  // Host window
  // ==========================================================================
  assign host_word = i_host.addr[AXIL_ADDR_W-1:2];
  assign host_in_range = (host_word < (AXIL_ADDR_W - 2)'(ENTRIES)) && (i_host.addr[1:0] == 2'b00);
  assign host_refuse   = !host_in_range
                      || (ctl_r.state == ST_SWEEP)
                      || (i_host.we && (ctl_r.state != ST_IDLE))
                      || (i_host.we && i_commit);

  // Triplicated, because the host access is held until it goes
  always_comb begin
    hst_nxt.pend  = hst_pend_nxt;
    hst_nxt.go    = hst_go_nxt;
    hst_nxt.we    = hst_we_nxt;
    hst_nxt.addr  = hst_addr_nxt;
    hst_nxt.wdata = hst_wdata_nxt;
  end

  ino_tmr_reg #(
      .WIDTH      ($bits(host_t)),
      .RESET_VALUE('0)
  ) u_host_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (hst_nxt),
      .o_q    (hst_r)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rej_r <= 1'b0;
    end else begin
      rej_r <= i_host.req && host_refuse;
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
    state_nxt = ctl_r.state;
    unique case (ctl_r.state)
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

  // State and sweep address, triplicated
  assign ctl_nxt = '{state: state_nxt, sweep_addr: sweep_addr_nxt};

  ino_tmr_reg #(
      .WIDTH      ($bits(ctl_t)),
      .RESET_VALUE(CTL_RESET)
  ) u_ctl_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (ctl_nxt),
      .o_q    (ctl_r)
  );

  // ==========================================================================
  // Status
  // ==========================================================================
  assign err_set = o_rd_err
                || (cp_r.v[1] && ram_rerr[active_q])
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
      end else if (i_commit && (ctl_r.state == ST_IDLE)) begin
        err_r <= 1'b0;
      end

      // A check's end only sets the flag, because a commit refused while it
      // ran must stay refused. The commit taken for checking clears it.
      if (CHECK) begin
        if (i_commit && (ctl_r.state != ST_IDLE)) begin
          refused_r <= 1'b1;
        end else if (i_commit) begin
          refused_r <= 1'b0;
        end else if (chk_done && chk_fail_final) begin
          refused_r <= 1'b1;
        end
        refuse_r <= (i_commit && (ctl_r.state != ST_IDLE)) || (chk_done && chk_fail_final);
      end
    end
  end

  assign o_ready   = (ctl_r.state != ST_SWEEP);
  assign o_busy    = (ctl_r.state != ST_IDLE);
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
      port_r.wr[j] == ((ctl_r.state == ST_SWEEP)
                  || ((j != int'(active_now)) && (cp_r.wr_v || (hst_go && hst_r.we)))));
  end

  // Port registers against the requests decoded in the cycle itself
  logic [1:0] ref_req;
  logic [AW-1:0] ref_addr[2];

  always_comb begin
    for (int j = 0; j < 2; j++) begin
      if (port_r.act_sel[j]) begin
        ref_req[j]  = port_r.wr[j] || own_go || cp_go;
        ref_addr[j] = own_go ? i_rd_addr : (cp_go ? cp_r.addr : port_r.wr_addr);
      end else begin
        ref_req[j]  = port_r.wr[j] || (hst_go && !hst_r.we) || chk_go;
        ref_addr[j] = chk_go ? chk_addr_r : ((hst_go && !hst_r.we) ? hst_r.addr : port_r.wr_addr);
      end
    end
  end

  a_go_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hst_r.go == (hst_r.pend && !cp_r.wr_v)
    && chk_go_r == ((ctl_r.state == ST_CHECK) && !chk_issued_r && !hst_r.pend)
    && cp_r.pre == ((ctl_r.state == ST_COPY) && !cp_r.issued && !hst_r.pend))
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

  // Outside the reset sweep only the shadow copy is written
  for (genvar j = 0; j < 2; j++) begin : g_check_shadow
    a_write_shadow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_we[j] && ctl_r.state != ST_SWEEP |-> !port_r.act_sel[j] && j != int'(active_now))
    else $error("table copy %0d: write to the active copy", j);
  end

  a_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) port_r.act_sel == {active_now, !active_now})
  else $error("copy select differs from the active copy");

  a_rd_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd |-> o_ready)
  else $error("owner read before the reset sweep ended");

  a_rd_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_valid |-> ram_rvalid[own_tag_r.ram[1]])
  else $error("owner read data missing");

  a_host_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_host.req |-> !hst_r.pend && !hst_v_r[0] && !hst_v_r[1])
  else $error("host request while one is in flight");

  a_rd_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd |-> (int'(i_rd_addr) < ENTRIES))
  else $error("owner read out of range");

  // A refusal holds until a commit is taken for checking
  if (CHECK) begin : g_check_refused
    a_refused_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_refused && !(i_commit && (ctl_r.state == ST_IDLE)) |=> o_refused)
    else $error("band map refusal cleared without a new commit");

    a_refused_set :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_commit && (ctl_r.state != ST_IDLE)) || (chk_done && chk_fail_final) |=> o_refused)
    else $error("band map commit refused without the refused flag");
  end
`endif

endmodule
