// ============================================================================
// ino_row_accum.sv : band binning row accumulator
// ============================================================================

module ino_row_accum
  import ino_pkg::*;
  import ino_ingest_pkg::*;
#(
    parameter  int PIXELS = 1024,
    parameter  int TP_AW  = 14,
    localparam int BW     = band_words(PIXELS),
    localparam int NRB    = row_rams_per_bank(PIXELS),
    localparam int NR     = 2 * NRB,
    localparam int SEL_W  = row_sel_w(PIXELS),
    localparam int HALF   = BW / 2,
    localparam int ADDR_W = row_addr_w(PIXELS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Beat in a bin, at the read stage
    input logic              i_valid,
    input logic              i_bin_first,
    input logic              i_bin_last,
    input logic              i_bank,
    input logic [ SEL_W-1:0] i_ram,
    input logic [ADDR_W-1:0] i_addr,
    input logic [BEAT_W-1:0] i_samples,
    input logic [       3:0] i_sat,
    input logic [       3:0] i_mask,
    input logic              i_tp_bank,
    input logic [ TP_AW-1:0] i_tp_addr,

    // Transposer write port
    output logic             o_tp_wr,
    output logic             o_tp_wr_bank,
    output logic [TP_AW-1:0] o_tp_wr_addr,
    output logic [ TP_W-1:0] o_tp_wr_data,

    output edac_evt_t [NR-1:0] o_evt
);

  // ==========================================================================
  // Word format
  // ==========================================================================
  // Each pixel keeps {sat, sum[15:0]} in 17 bits. The top bit marks a word
  // built on an uncorrectable read, so the mark survives later bands.
  localparam int LANE_W = X_W + 1;
  localparam int ROW_W = 4 * LANE_W + 1;
  localparam int UNC_B = 4 * LANE_W;
  localparam int RI_W = $clog2(NR);
  localparam int RAM_CODES = 1 << RI_W;

  typedef struct packed {
    logic              first;
    logic [BEAT_W-1:0] samples;
    logic [3:0]        sat;
    logic [3:0]        mask;
  } beat_t;

  typedef struct packed {
    logic              unc;
    logic [3:0]        sat;
    logic [BEAT_W-1:0] sums;
    logic [3:0]        mask;
  } sum_t;

  // Write steering of a beat, from the read stage to the write stage
  typedef struct packed {
    logic              valid;
    logic              last;
    logic              bank;
    logic [SEL_W-1:0]  ram;
    logic [ADDR_W-1:0] addr;
    logic              tp_bank;
    logic [TP_AW-1:0]  tp_addr;
  } steer_t;

  // ==========================================================================
  // Declarations
  // ==========================================================================
  beat_t                  beat_s4;
  beat_t                  beat_s5_r;
  beat_t                  beat_s6_r;
  sum_t                   sum_s6;
  sum_t                   sum_s7_r;
  steer_t                 steer_s4;
  steer_t [          7:5] steer_r;

  logic                   rd_go;
  logic   [     RI_W-1:0] rd_ram;
  logic   [     RI_W-1:0] rd_ram_s5_r;
  logic   [     RI_W-1:0] rd_ram_s6_r;
  logic                   wr_go;
  logic   [     RI_W-1:0] wr_ram;
  logic   [    ROW_W-1:0] wr_word;

  logic   [       NR-1:0] ram_rd;
  logic   [       NR-1:0] ram_wr;
  logic   [    ROW_W-1:0] ram_rdata   [RAM_CODES];
  logic   [RAM_CODES-1:0] ram_rerr;

  logic   [    ROW_W-1:0] part;
  logic                   part_err;

  // ==========================================================================
  // Read stage
  // ==========================================================================
  always_comb begin
    beat_s4         = '0;
    beat_s4.first   = i_bin_first;
    beat_s4.samples = i_samples;
    beat_s4.sat     = i_sat;
    beat_s4.mask    = i_mask;
  end

  // Cleared between beats, so the copies never take the unknown fields of
  // an idle cycle, which would break their agreement check in simulation
  always_comb begin
    steer_s4       = '0;
    steer_s4.valid = i_valid;
    if (i_valid) begin
      steer_s4.last    = i_bin_last;
      steer_s4.bank    = i_bank;
      steer_s4.ram     = i_ram;
      steer_s4.addr    = i_addr;
      steer_s4.tp_bank = i_tp_bank;
      steer_s4.tp_addr = i_tp_addr;
    end
  end

  // The first band of a bin starts from zero and reads nothing. Later bands
  // read the bank the previous band wrote.
  assign rd_go  = i_valid && !i_bin_first;
  assign rd_ram = RI_W'((~i_bank) ? NRB : 0) + RI_W'(i_ram);

  // Triplicated, because an upset would write a valid word into another
  // accumulator or transposer word, or drop or repeat a write
  ino_tmr_reg #(
      .WIDTH      (3 * $bits(steer_t)),
      .RESET_VALUE('0)
  ) u_steer_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    ({steer_r[6:5], steer_s4}),
      .o_q    (steer_r)
  );

  always_ff @(posedge i_clk) begin
    beat_s5_r   <= beat_s4;
    beat_s6_r   <= beat_s5_r;
    rd_ram_s5_r <= rd_ram;
    rd_ram_s6_r <= rd_ram_s5_r;
  end

  // ==========================================================================
  // Sum stage
  // ==========================================================================
  assign part     = beat_s6_r.first ? '0 : ram_rdata[rd_ram_s6_r];
  assign part_err = !beat_s6_r.first && ram_rerr[rd_ram_s6_r];

  always_comb begin
    sum_s6      = '0;
    sum_s6.unc  = part[UNC_B] || part_err;
    sum_s6.mask = beat_s6_r.mask;
    for (int n = 0; n < 4; n++) begin
      sum_s6.sums[n*X_W+:X_W] = part[n*LANE_W+:X_W] + beat_s6_r.samples[n*SAMPLE_W+:SAMPLE_W];
      sum_s6.sat[n]           = part[n*LANE_W+X_W] || beat_s6_r.sat[n];
    end
  end

  always_ff @(posedge i_clk) begin
    sum_s7_r <= sum_s6;
  end

  // ==========================================================================
  // Write stage
  // ==========================================================================
  assign wr_go  = steer_r[7].valid && !steer_r[7].last;
  assign wr_ram = RI_W'(steer_r[7].bank ? NRB : 0) + RI_W'(steer_r[7].ram);

  always_comb begin
    wr_word        = '0;
    wr_word[UNC_B] = sum_s7_r.unc;
    for (int n = 0; n < 4; n++) begin
      wr_word[n*LANE_W+:LANE_W] = {sum_s7_r.sat[n], sum_s7_r.sums[n*X_W+:X_W]};
    end
  end

  assign o_tp_wr      = steer_r[7].valid && steer_r[7].last;
  assign o_tp_wr_bank = steer_r[7].tp_bank;
  assign o_tp_wr_addr = steer_r[7].tp_addr;
  assign o_tp_wr_data = {sum_s7_r.mask, {4{sum_s7_r.unc}}, sum_s7_r.sat, sum_s7_r.sums};

  // ==========================================================================
  // Accumulator RAMs
  // ==========================================================================
  // Bank b holds RAMs b*NRB .. b*NRB+NRB-1: two halves of a band, or one RAM
  // per word for bands shorter than six words.
  for (genvar r = 0; r < NR; r++) begin : g_ram
    localparam int SEL = r % NRB;
    localparam int USED_WORDS = (NRB == 2) ? ((SEL == 0) ? HALF : BW - HALF) : 1;
    localparam int WORDS = USED_WORDS;
    localparam int RAW = (WORDS > 1) ? $clog2(WORDS) : 1;

    logic                req;
    logic      [RAW-1:0] addr;
    edac_evt_t [    0:0] evt;

    assign ram_rd[r] = rd_go && (rd_ram == RI_W'(r));
    assign ram_wr[r] = wr_go && (wr_ram == RI_W'(r));
    assign req       = ram_rd[r] || ram_wr[r];
    assign addr      = ram_wr[r] ? RAW'(steer_r[7].addr) : RAW'(i_addr);

    ino_edac_ram #(
        .WORDS     (WORDS),
        .DATA_W    (ROW_W),
        .MEM       (MEM_ROWACC),
        .INST      (r),
        .WRITE_BACK(0),
        .SWEEP     (0),
        .SPLIT     (1)
    ) u_edac (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (req),
        .i_we       (ram_wr[r]),
        .i_addr     (addr),
        .i_wdata    (wr_word),
        .i_free     (!req),
        .i_sweep_en (1'b0),
        .i_sweep_last (addr_bits(WORDS)'(WORDS - 1)),
        .o_rvalid   (),
        .o_rdata    (ram_rdata[r]),
        .o_rerr     (ram_rerr[r]),
        .o_evt      (evt),
        .o_sweep_dbl()
    );

    assign o_evt[r] = evt[0];
  end

  // Unused codes of the RAM index read as zero
  for (genvar r = NR; r < RAM_CODES; r++) begin : g_unused
    assign ram_rdata[r] = '0;
    assign ram_rerr[r]  = 1'b0;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  for (genvar r = 0; r < NR; r++) begin : g_chk_port
    a_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ram_rd[r] && ram_wr[r]))
    else $error("row accumulator RAM %0d: read and write in one cycle", r);
  end
`endif

endmodule
