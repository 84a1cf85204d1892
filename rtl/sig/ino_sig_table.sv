// ============================================================================
// ino_sig_table.sv : double-copy signature table with block-start commit
// ============================================================================

module ino_sig_table
  import ino_pkg::*;
#(
    parameter  int TARGETS   = 4,
    parameter  int DET_BANDS = 64,
    localparam int WORDS     = sig_words(DET_BANDS, TARGETS),
    localparam int AW        = (WORDS > 1) ? $clog2(WORDS) : 1,
    localparam int EN_W      = (TARGETS > 0) ? TARGETS : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Run reads of the active copy
    input  logic             i_rd,
    input  logic [   AW-1:0] i_rd_addr,
    output logic             o_rd_valid,
    output logic [SIG_W-1:0] o_rd_data,
    output logic             o_rd_err,

    // Block start and commit
    input  logic i_block_start,
    input  logic i_commit,
    output logic o_swap,

    // Host window on the shadow copy and TARGET_EN
    input  host_req_t i_host,
    output host_rsp_t o_host,

    // Active target enables
    output logic [EN_W-1:0] o_target_en,

    // Status
    output logic                     o_ready,
    output logic                     o_pending,
    output logic                     o_busy,
    output logic      [MF_GEN_W-1:0] o_gen,
    output logic                     o_err,
    output edac_evt_t [         1:0] o_evt
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int CNT_W = AW + 1;
  localparam int HOST_WORD_W = AXIL_ADDR_W - 2;

  // Byte offsets in the window
  localparam logic [AXIL_ADDR_W-1:0] TARGET_EN_ADDR = 16'h0800;

  typedef enum logic [1:0] {
    ST_SWEEP = 2'd0,
    ST_IDLE  = 2'd1,
    ST_COPY  = 2'd2
  } state_e;

  // Triplicated control, one register per group
  typedef struct packed {
    state_e              state;
    logic [AW-1:0]       sweep_addr;
    logic                pend;
    logic                active;
    logic [MF_GEN_W-1:0] gen;
    logic [EN_W-1:0]     en_shadow;
    logic [EN_W-1:0]     en_active;
  } ctl_t;

  typedef struct packed {
    logic             issued;
    logic [AW-1:0]    addr;
    logic [1:0]       v;
    logic [AW-1:0]    addr_p1;
    logic [AW-1:0]    addr_p2;
    logic             wr_v;
    logic [AW-1:0]    wr_addr;
    logic [CNT_W-1:0] wr_count;
    logic [SIG_W-1:0] wr_data;
  } copy_t;

  typedef struct packed {
    logic             pend;
    logic             we;
    logic [AW-1:0]    addr;
    logic [SIG_W-1:0] wdata;
  } host_t;

  typedef struct packed {
    logic [1:0] v;
    logic [1:0] ram;
  } own_tag_t;

  localparam ctl_t CTL_RESET = '{
      state: ST_SWEEP,
      sweep_addr: '0,
      pend: 1'b0,
      active: 1'b0,
      gen: '0,
      en_shadow: '0,
      en_active: '0
  };

  // ==========================================================================
  // Declarations
  // ==========================================================================
  ctl_t                        ctl_nxt;
  ctl_t                        ctl_r;
  copy_t                       cp_nxt;
  copy_t                       cp_r;
  host_t                       hst_nxt;
  host_t                       hst_r;
  own_tag_t                    own_tag_nxt;
  own_tag_t                    own_tag_r;

  state_e                      state_nxt;
  logic                        swap_now;
  logic                        active_now;
  logic                        sweep_on;
  logic                        sweep_last;

  logic                        own_go;
  logic                        cp_go;
  logic                        cp_done;
  logic                        hst_go;

  logic      [HOST_WORD_W-1:0] host_word;
  logic                        host_aligned;
  logic                        host_table;
  logic                        host_en;
  logic                        host_write_ok;
  logic                        host_refuse;
  logic                        en_write;
  logic                        en_ack_r;
  logic                        en_we_r;
  logic      [            1:0] hst_v_r;
  logic      [            1:0] hst_we_p_r;
  logic      [            1:0] hst_ram_r;
  logic                        rej_r;
  host_rsp_t                   rsp_r;

  logic                        err_r;

  logic      [            1:0] ram_req;
  logic      [            1:0] ram_we;
  logic      [         AW-1:0] ram_addr      [2];
  logic      [      SIG_W-1:0] ram_wdata     [2];
  logic      [            1:0] ram_rvalid;
  logic      [      SIG_W-1:0] ram_rdata     [2];
  logic      [            1:0] ram_rerr;
  logic      [            2:0] ram_users     [2];

  // ==========================================================================
  // Swap
  // ==========================================================================
  // The swap is taken in the block-start cycle itself, so the copy select of
  // that cycle already names the new active copy.
  assign sweep_on   = (ctl_r.state == ST_SWEEP);
  assign swap_now   = ctl_r.pend && (ctl_r.state == ST_IDLE) && i_block_start;
  assign active_now = ctl_r.active ^ swap_now;
  assign sweep_last = (ctl_r.sweep_addr == AW'(WORDS - 1));

  // ==========================================================================
  // Access decisions
  // ==========================================================================
  // The run read always goes. The copy read yields to it and to a waiting
  // host access, and the host access waits for a copy write.
  assign own_go     = i_rd && !sweep_on;
  assign cp_go      = (ctl_r.state == ST_COPY) && !cp_r.issued && !i_rd && !hst_r.pend;
  assign hst_go     = hst_r.pend && !cp_r.wr_v && !sweep_on;

  always_comb begin
    for (int j = 0; j < 2; j++) begin
      if (1'(j) == active_now) begin
        ram_req[j]   = sweep_on || own_go || cp_go;
        ram_we[j]    = sweep_on;
        ram_addr[j]  = sweep_on ? ctl_r.sweep_addr : (own_go ? i_rd_addr : cp_r.addr);
        ram_users[j] = 3'(sweep_on) + 3'(own_go) + 3'(cp_go);
      end else begin
        ram_req[j] = sweep_on || cp_r.wr_v || hst_go;
        ram_we[j]  = sweep_on || cp_r.wr_v || (hst_go && hst_r.we);
        if (sweep_on) begin
          ram_addr[j] = ctl_r.sweep_addr;
        end else if (cp_r.wr_v) begin
          ram_addr[j] = cp_r.wr_addr;
        end else begin
          ram_addr[j] = hst_r.addr;
        end
        ram_users[j] = 3'(sweep_on) + 3'(cp_r.wr_v) + 3'(hst_go);
      end
      if (sweep_on) begin
        ram_wdata[j] = '0;
      end else if (cp_r.wr_v) begin
        ram_wdata[j] = cp_r.wr_data;
      end else begin
        ram_wdata[j] = hst_r.wdata;
      end
    end
  end

  // ==========================================================================
  // Copies
  // ==========================================================================
  // Reported under the band map's memory identifier as instances 2 and 3,
  // because a new identifier would grow the error log of every build.
  for (genvar j = 0; j < 2; j++) begin : g_copy
    edac_evt_t [0:0] evt;

    ino_edac_ram #(
        .WORDS     (WORDS),
        .DATA_W    (SIG_W),
        .MEM       (MEM_BANDMAP),
        .INST      (2 + j),
        .WRITE_BACK(1),
        .SWEEP     (1),
        .SPLIT     (1)
    ) u_edac (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_req       (ram_req[j]),
        .i_we        (ram_we[j]),
        .i_addr      (ram_addr[j]),
        .i_wdata     (ram_wdata[j]),
        .i_free      (!ram_req[j]),
        .i_sweep_en  (!sweep_on),
        .i_sweep_last(AW'(WORDS - 1)),
        .o_rvalid    (ram_rvalid[j]),
        .o_rdata     (ram_rdata[j]),
        .o_rerr      (ram_rerr[j]),
        .o_evt       (evt),
        .o_sweep_dbl ()
    );

    assign o_evt[j] = evt[0];
  end

  // ==========================================================================
  // Run read data
  // ==========================================================================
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

  assign o_rd_valid = own_tag_r.v[1];
  assign o_rd_data  = ram_rdata[own_tag_r.ram[1]];
  assign o_rd_err   = own_tag_r.v[1] && ram_rerr[own_tag_r.ram[1]];

  // ==========================================================================
  // Background copy
  // ==========================================================================
  // Addresses, tags and data are triplicated, because an upset in one would
  // write a wrong word into the shadow copy.
  assign cp_done    = cp_r.wr_v && (cp_r.wr_count == CNT_W'(WORDS - 1));

  always_comb begin
    cp_nxt.issued = cp_r.issued;
    cp_nxt.addr   = cp_r.addr;
    if (ctl_r.state != ST_COPY) begin
      cp_nxt.issued = 1'b0;
      cp_nxt.addr   = '0;
    end else if (cp_go) begin
      cp_nxt.issued = (cp_r.addr == AW'(WORDS - 1));
      cp_nxt.addr   = cp_r.addr + AW'(1);
    end
    cp_nxt.v       = {cp_r.v[0], cp_go};
    cp_nxt.addr_p1 = cp_r.addr;
    cp_nxt.addr_p2 = cp_r.addr_p1;
    cp_nxt.wr_v    = cp_r.v[1];
    cp_nxt.wr_addr = cp_r.addr_p2;
    cp_nxt.wr_data = cp_r.v[1] ? ram_rdata[ctl_r.active] : cp_r.wr_data;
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
  // Writes are refused from the commit until the copy has ended, so a write
  // is never lost to the copy and the shadow holds still while it waits.
  assign host_word     = i_host.addr[AXIL_ADDR_W-1:2];
  assign host_aligned  = (i_host.addr[1:0] == 2'b00);
  assign host_table    = host_aligned && (host_word < HOST_WORD_W'(WORDS));
  assign host_en       = (i_host.addr == TARGET_EN_ADDR);
  assign host_write_ok = (ctl_r.state == ST_IDLE) && !ctl_r.pend && !i_commit;
  assign host_refuse   = !(host_table || host_en)
                      || (host_table && sweep_on)
                      || (i_host.we && !host_write_ok);
  assign en_write      = i_host.req && host_en && i_host.we && !host_refuse;

  // Triplicated, because the access is held until it goes
  always_comb begin
    hst_nxt.pend  = (i_host.req && host_table && !host_refuse) || (hst_r.pend && !hst_go);
    hst_nxt.we    = i_host.req ? i_host.we : hst_r.we;
    hst_nxt.addr  = i_host.req ? AW'(host_word) : hst_r.addr;
    hst_nxt.wdata = i_host.req ? i_host.wdata[SIG_W-1:0] : hst_r.wdata;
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
      hst_v_r  <= '0;
      rej_r    <= 1'b0;
      en_ack_r <= 1'b0;
    end else begin
      hst_v_r  <= {hst_v_r[0], hst_go};
      rej_r    <= i_host.req && host_refuse;
      en_ack_r <= i_host.req && host_en && !host_refuse;
    end
  end

  always_ff @(posedge i_clk) begin
    hst_ram_r  <= {hst_ram_r[0], !active_now};
    hst_we_p_r <= {hst_we_p_r[0], hst_r.we};
    en_we_r    <= i_host.we;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r <= '0;
    end else begin
      rsp_r <= '0;
      if (rej_r) begin
        rsp_r.ack <= 1'b1;
        rsp_r.err <= 1'b1;
      end else if (en_ack_r) begin
        rsp_r.ack <= 1'b1;
        if (!en_we_r) begin
          rsp_r.rdata <= AXIL_DATA_W'(ctl_r.en_shadow);
        end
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
  // A commit while one waits joins it, the one in the swap cycle included,
  // because the shadow cannot change in between.
  always_comb begin
    state_nxt = ctl_r.state;
    unique case (ctl_r.state)
      ST_SWEEP: begin
        if (sweep_last) state_nxt = ST_IDLE;
      end
      ST_IDLE: begin
        if (swap_now) state_nxt = ST_COPY;
      end
      ST_COPY: begin
        if (cp_done) state_nxt = ST_IDLE;
      end
      default: state_nxt = ST_SWEEP;
    endcase
  end

  always_comb begin
    ctl_nxt            = ctl_r;
    ctl_nxt.state      = state_nxt;
    ctl_nxt.sweep_addr = sweep_on ? ctl_r.sweep_addr + AW'(1) : ctl_r.sweep_addr;
    ctl_nxt.pend       = !swap_now && (ctl_r.pend || i_commit);
    ctl_nxt.active     = active_now;
    ctl_nxt.gen        = ctl_r.gen + MF_GEN_W'(swap_now);
    if (en_write) begin
      ctl_nxt.en_shadow = i_host.wdata[EN_W-1:0];
    end
    if (swap_now) begin
      ctl_nxt.en_active = ctl_r.en_shadow;
    end
    if (TARGETS == 0) begin
      ctl_nxt.en_shadow = '0;
      ctl_nxt.en_active = '0;
    end
  end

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
  // A run's uncorrectable word holds the error until a commit takes effect.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= 1'b0;
    end else if (o_rd_err) begin
      err_r <= 1'b1;
    end else if (swap_now) begin
      err_r <= 1'b0;
    end
  end

  assign o_target_en = swap_now ? ctl_r.en_shadow : ctl_r.en_active;
  assign o_swap      = swap_now;
  assign o_ready     = !sweep_on;
  assign o_pending   = ctl_r.pend;
  assign o_busy      = (ctl_r.state == ST_COPY);
  assign o_gen       = ctl_r.gen;
  assign o_err       = err_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  if (TARGETS < 1 || TARGETS > MAX_TARGETS) begin : g_bad_targets
    $error("TARGETS must be 1 to %0d", MAX_TARGETS);
  end

  if (4 * WORDS > int'(TARGET_EN_ADDR)) begin : g_bad_window
    $error("signature table overlaps TARGET_EN");
  end

  for (genvar j = 0; j < 2; j++) begin : g_chk_port
    a_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_users[j] <= 3'd1)
    else $error("signature copy %0d: two accesses in one cycle", j);

    a_write_shadow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_we[j] && !sweep_on |-> (j != int'(active_now)))
    else $error("signature copy %0d: write to the active copy", j);
  end

  // Swap only at a block start with a commit waiting
  a_swap_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_swap |-> i_block_start && ctl_r.pend && !sweep_on)
  else $error("swap without a waiting commit at a block start");

  // A waiting commit swaps at the first block start with the table idle
  a_swap_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_block_start && ctl_r.pend && (ctl_r.state == ST_IDLE) |-> o_swap)
  else $error("waiting commit missed its block start");

  // Exactly once: the request is spent in the swap cycle
  a_swap_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_swap |=> !o_pending && o_busy)
  else $error("commit still waiting after its swap");

  a_swap_gen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |=> o_gen == $past(
      o_gen
  ) + MF_GEN_W'($past(
      o_swap
  )))
  else $error("generation differs from the swap count");

  a_swap_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |=> ctl_r.active == ($past(
      ctl_r.active
  ) ^ $past(
      o_swap
  )))
  else $error("copy select changed without a swap");

  a_rd_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd |-> o_ready)
  else $error("run read before the reset sweep ended");

  a_rd_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd |-> (int'(i_rd_addr) < WORDS))
  else $error("run read out of range");

  a_rd_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_valid |-> ram_rvalid[own_tag_r.ram[1]])
  else $error("run read data missing");

  a_host_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_host.req |-> !hst_r.pend && !hst_v_r[0] && !hst_v_r[1] && !rej_r && !en_ack_r)
  else $error("host request while one is in flight");

  a_copy_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ctl_r.state != ST_COPY) |-> !cp_r.wr_v && (cp_r.v == '0))
  else $error("copy access outside the copy");
`endif

endmodule
