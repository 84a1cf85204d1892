// ============================================================================
// ino_error_log.sv : EDAC event counters and event log
// ============================================================================

module ino_error_log
  import ino_pkg::*;
#(
    parameter int N_SRC = 8
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  edac_evt_t [N_SRC-1:0] i_evt,
    input  logic                  i_clear,
    input  host_req_t             i_host,
    output host_rsp_t             o_host,
    output logic                  o_uncorr,
    output logic                  o_corr
);

  // ==========================================================================
  // Sizes and register map
  // ==========================================================================
  localparam int COUNT_W = 32;
  localparam int KINDS = 3;
  localparam int CORRECTED = 0;
  localparam int UNCORRECTED = 1;
  localparam int NOT_WRITTEN = 2;
  localparam int GROUP = 8;
  localparam int GROUPS = (N_SRC + GROUP - 1) / GROUP;
  localparam int GROUP_CNT_W = $clog2(GROUP + 1);
  localparam int CYCLE_CNT_W = $clog2(N_SRC + 1);
  localparam int LOG_DEPTH = 16;
  localparam int LOG_IDX_W = $clog2(LOG_DEPTH);
  localparam int LOG_CNT_W = LOG_IDX_W + 1;

  localparam logic [AXIL_ADDR_W-1:0] COUNTERS_END = AXIL_ADDR_W'(16 * MEM_KINDS);
  localparam logic [AXIL_ADDR_W-1:0] LOG_STATUS = 16'h0100;
  localparam logic [AXIL_ADDR_W-1:0] LOG_BASE = 16'h0140;
  localparam logic [AXIL_ADDR_W-1:0] LOG_END = LOG_BASE + 16'(8 * LOG_DEPTH);

  typedef struct packed {
    logic                  dbl;
    logic                  lost;
    logic                  sweep;
    mem_id_e               mem;
    logic [3:0]            inst;
    logic [EVT_ADDR_W-1:0] addr;
    logic [EVT_SYN_W-1:0]  syndrome;
  } log_entry_t;

  // ==========================================================================
  // Stage 1: input register
  // ==========================================================================
  edac_evt_t [N_SRC-1:0] evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_r <= '0;
    end else begin
      evt_r <= i_evt;
    end
  end

  // ==========================================================================
  // Stage 2: counts per group of sources, log arbitration
  // ==========================================================================
  logic       [MEM_KINDS-1:0][KINDS-1:0][ N_SRC-1:0]                  hit;
  logic       [MEM_KINDS-1:0][KINDS-1:0][GROUPS-1:0][GROUP_CNT_W-1:0] group_count_nxt;
  logic       [MEM_KINDS-1:0][KINDS-1:0][GROUPS-1:0][GROUP_CNT_W-1:0] group_count_r;
  logic                                                               any_corr;
  logic                                                               any_uncorr;
  logic                                                               first_found;
  logic                                                               arbitration_lost;
  log_entry_t                                                         first_entry;
  logic                                                               select_valid_r;
  logic                                                               select_lost_r;
  log_entry_t                                                         select_entry_r;

  always_comb begin
    for (int m = 0; m < MEM_KINDS; m++) begin
      for (int s = 0; s < N_SRC; s++) begin
        hit[m][CORRECTED][s]   = evt_r[s].valid && !evt_r[s].dbl && (evt_r[s].mem == mem_id_e'(m));
        hit[m][UNCORRECTED][s] = evt_r[s].valid && evt_r[s].dbl && (evt_r[s].mem == mem_id_e'(m));
        hit[m][NOT_WRITTEN][s] = evt_r[s].valid && evt_r[s].lost && (evt_r[s].mem == mem_id_e'(m));
      end
    end
  end

  always_comb begin
    for (int m = 0; m < MEM_KINDS; m++) begin
      for (int k = 0; k < KINDS; k++) begin
        for (int g = 0; g < GROUPS; g++) begin
          group_count_nxt[m][k][g] = '0;
          for (int s = g * GROUP; s < (g + 1) * GROUP && s < N_SRC; s++) begin
            group_count_nxt[m][k][g] += GROUP_CNT_W'(hit[m][k][s]);
          end
        end
      end
    end
  end

  // Lowest source index wins the log
  always_comb begin
    first_found      = 1'b0;
    arbitration_lost = 1'b0;
    first_entry      = '0;
    for (int s = 0; s < N_SRC; s++) begin
      if (evt_r[s].valid) begin
        if (first_found) begin
          arbitration_lost = 1'b1;
        end else begin
          first_found          = 1'b1;
          first_entry.dbl      = evt_r[s].dbl;
          first_entry.lost     = evt_r[s].lost;
          first_entry.sweep    = evt_r[s].sweep;
          first_entry.mem      = evt_r[s].mem;
          first_entry.inst     = evt_r[s].inst;
          first_entry.addr     = evt_r[s].addr;
          first_entry.syndrome = evt_r[s].syndrome;
        end
      end
    end
  end

  always_comb begin
    any_corr   = 1'b0;
    any_uncorr = 1'b0;
    for (int s = 0; s < N_SRC; s++) begin
      any_corr |= evt_r[s].valid && !evt_r[s].dbl;
      any_uncorr |= evt_r[s].valid && evt_r[s].dbl;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_count_r  <= '0;
      select_valid_r <= 1'b0;
      select_lost_r  <= 1'b0;
      o_corr         <= 1'b0;
      o_uncorr       <= 1'b0;
    end else begin
      group_count_r  <= group_count_nxt;
      select_valid_r <= first_found;
      select_lost_r  <= arbitration_lost;
      o_corr         <= any_corr;
      o_uncorr       <= any_uncorr;
    end
  end

  always_ff @(posedge i_clk) begin
    select_entry_r <= first_entry;
  end

  // ==========================================================================
  // Stage 3: counts per cycle
  // ==========================================================================
  logic [MEM_KINDS-1:0][KINDS-1:0][CYCLE_CNT_W-1:0] cycle_count_nxt;
  logic [MEM_KINDS-1:0][KINDS-1:0][CYCLE_CNT_W-1:0] cycle_count_r;

  always_comb begin
    for (int m = 0; m < MEM_KINDS; m++) begin
      for (int k = 0; k < KINDS; k++) begin
        cycle_count_nxt[m][k] = '0;
        for (int g = 0; g < GROUPS; g++) begin
          cycle_count_nxt[m][k] += CYCLE_CNT_W'(group_count_r[m][k][g]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_count_r <= '0;
    end else begin
      cycle_count_r <= cycle_count_nxt;
    end
  end

  // ==========================================================================
  // Stage 4: counters
  // ==========================================================================
  logic [MEM_KINDS-1:0][KINDS-1:0][COUNT_W-1:0] counter_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counter_r <= '0;
    end else begin
      for (int m = 0; m < MEM_KINDS; m++) begin
        for (int k = 0; k < KINDS; k++) begin
          counter_r[m][k] <= counter_r[m][k] + COUNT_W'(cycle_count_r[m][k]);
        end
      end
    end
  end

  // ==========================================================================
  // Log
  // ==========================================================================
  // A clear keeps the event arriving in the same cycle as the first entry
  log_entry_t [LOG_DEPTH-1:0] log_r;
  logic       [LOG_CNT_W-1:0] log_count_r;
  logic       [LOG_CNT_W-1:0] log_count_nxt;
  logic       [LOG_CNT_W-1:0] log_base;
  logic                       log_overflow_r;
  logic                       log_overflow_nxt;
  logic                       log_write;

  always_comb begin
    log_base = i_clear ? '0 : log_count_r;
    log_write = select_valid_r && (log_base < LOG_CNT_W'(LOG_DEPTH));
    log_count_nxt = log_base + LOG_CNT_W'(log_write);
    log_overflow_nxt = (log_overflow_r && !i_clear) || select_lost_r
                       || (select_valid_r && !log_write);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_count_r    <= '0;
      log_overflow_r <= 1'b0;
    end else begin
      log_count_r    <= log_count_nxt;
      log_overflow_r <= log_overflow_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (log_write) begin
      log_r[log_base[LOG_IDX_W-1:0]] <= select_entry_r;
    end
  end

  // ==========================================================================
  // Register window
  // ==========================================================================
  logic                         host_req_r;
  logic                         host_we_r;
  logic       [AXIL_ADDR_W-1:0] host_addr_r;
  logic       [            3:0] mem_index;
  logic       [            1:0] counter_index;
  logic       [  LOG_IDX_W-1:0] log_index;
  logic                         unused_wdata;
  log_entry_t                   log_entry;
  logic       [AXIL_DATA_W-1:0] read_data;
  logic                         read_ok;
  host_rsp_t                    host_rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_req_r <= 1'b0;
    end else begin
      host_req_r <= i_host.req;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_host.req) begin
      host_we_r   <= i_host.we;
      host_addr_r <= i_host.addr;
    end
  end

  assign mem_index     = host_addr_r[7:4];
  assign counter_index = host_addr_r[3:2];
  assign log_index     = LOG_IDX_W'((host_addr_r - LOG_BASE) >> 3);
  assign unused_wdata  = ^i_host.wdata;
  assign log_entry     = log_r[log_index];

  // Counter select over every index, unused places read zero
  logic [15:0][3:0][COUNT_W-1:0] counter_read;

  always_comb begin
    counter_read = '0;
    for (int m = 0; m < MEM_KINDS; m++) begin
      for (int k = 0; k < KINDS; k++) begin
        counter_read[m][k] = counter_r[m][k];
      end
    end
  end

  always_comb begin
    read_data = '0;
    read_ok   = 1'b0;
    if (host_addr_r[1:0] != 2'b00) begin
      read_ok = 1'b0;
    end else if (host_addr_r < COUNTERS_END) begin
      read_ok = (counter_index != 2'd3);
      if (read_ok) begin
        read_data = counter_read[mem_index][counter_index];
      end
    end else if (host_addr_r == LOG_STATUS) begin
      read_ok        = 1'b1;
      read_data[4:0] = 5'(log_count_r);
      read_data[8]   = log_overflow_r;
    end else if (host_addr_r >= LOG_BASE && host_addr_r < LOG_END) begin
      read_ok = 1'b1;
      if (LOG_CNT_W'(log_index) < log_count_r) begin
        if (host_addr_r[2]) begin
          read_data = AXIL_DATA_W'(log_entry.addr);
        end else begin
          read_data[31]    = log_entry.dbl;
          read_data[30]    = log_entry.lost;
          read_data[29]    = log_entry.sweep;
          read_data[27:24] = log_entry.mem;
          read_data[23:20] = log_entry.inst;
          read_data[9:0]   = log_entry.syndrome;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_rsp_r <= '0;
    end else begin
      host_rsp_r.ack   <= host_req_r;
      host_rsp_r.err   <= host_req_r && (host_we_r || !read_ok);
      host_rsp_r.rdata <= (host_req_r && !host_we_r) ? read_data : '0;
    end
  end

  assign o_host = host_rsp_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_log_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) log_count_r <= LOG_CNT_W'(LOG_DEPTH));

  a_one_request_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) host_req_r |-> !i_host.req);
`endif

endmodule
