==========================================
Inowroclaw-RXD Interface Specification
==========================================

1 Ports
=======

The block has one clock and one synchronous active-low reset. Every port is
sampled or driven on the rising edge of ``i_clk``. While ``i_rst_n`` is low no
port accepts a transfer: ``o_s_axis_tready``, ``o_s_axil_awready``,
``o_s_axil_wready``, ``o_s_axil_arready`` and ``o_m_axi_bready`` are low, and
``o_m_axi_awvalid``, ``o_m_axi_wvalid``, ``o_rec_valid`` and ``o_irq`` are low.

The slave on the memory port must be reset together with ``i_rst_n``, so that
no burst or write response is outstanding across a reset. The bursts in
flight at a reset are abandoned. A write response that arrives after a reset
for a burst issued before it stops the event writer until the next reset.

The ports are listed below.

=================== ===== ====== ====================================================
Port                Dir   Width  Function
=================== ===== ====== ====================================================
i_clk               in    1      core clock
i_rst_n             in    1      synchronous reset, active low
i_s_axis_tdata      in    64     four 16-bit samples, lowest pixel in bits 15:0
i_s_axis_tvalid     in    1      beat valid
o_s_axis_tready     out   1      high from the end of the table sweep until reset
i_s_axis_tlast      in    1      last beat of a line
i_s_axis_tuser      in    1      first beat of a line
i_time_tag          in    64     spacecraft time, sampled with the first beat
i_s_axil_*          in    ---    AXI4-Lite slave, 16-bit address, 32-bit data
o_s_axil_*          out   ---    AXI4-Lite slave responses
o_m_axi_aw*         out   ---    AXI4 write address, 32-bit address, ID 0
o_m_axi_w*          out   ---    AXI4 write data, 128 bits, all strobes set
i_m_axi_b*          in    ---    AXI4 write response
o_m_axi_bready      out   1      low in reset, high otherwise
o_rec_valid         out   1      record tap valid, one cycle per record
o_rec_data          out   128    record tap data
o_irq               out   1      interrupt, level, active high
=================== ===== ====== ====================================================

The record tap is never stalled. Every record appears there at its scheduled
cycle (Inowroclaw-RXD Specification, section 3.2), whatever the state of the
event writer.

2 Sensor Stream
===============

A line is IN_BANDS x PIXELS / 4 beats in band-major order, and beat j of
band b carries pixels 4j to 4j + 3 of that band. ``tuser`` marks the first
beat and ``tlast`` the last. A beat with ``tuser`` set always starts a new
line, and a line in progress is then dropped as short. A line whose last beat
comes without ``tlast`` is dropped as long at that beat. ``i_time_tag`` is
sampled in the handshake cycle of the first beat.

3 Records
=========

Records are 128 bits wide. Bits 127:126 give the record type.

========= ======================================
Type      Record
========= ======================================
0         void (all other bits zero)
1         pixel record
2         line summary
3         target record
========= ======================================

3.1 Pixel record
----------------

A pixel record is written for every flagged pixel. Its fields are given
below.

========= ========== ======================================================================
Bits      Field      Content
========= ========== ======================================================================
127:126   type       1
125:112   line       line number, bits 13:0
111       sat        a sample of the pixel was saturated
110       uncorr     an uncorrectable memory word touched the pixel's data
109       no_stats   scored without valid coefficients, d = 0
108       stale      stale flag of the active bank, valid or not
107       host       active bank valid and loaded by the host, and the pixel scored with statistics
106:96    pixel      pixel index
95:64     score      d as IEEE-754 binary32
63:0      time       time tag of the line
========= ========== ======================================================================

3.2 Line summary
----------------

Every accepted line gives one summary after its last pixel record. Its
fields are given below.

========= ========== ======================================================================
Bits      Field      Content
========= ========== ======================================================================
127:126   type       2
125:119   line       line number, bits 6:0
118       no_stats   a pixel of the line was scored without statistics
117       stale      stale flag of the active bank, valid or not
116       host       a pixel of the line carries the host bit
115:108   dropped    records dropped since the previous summary was formed, counting that summary if it was dropped, saturating at 255
107:100   window     live blocks of the run that made the active bank, 0 for a host or invalid bank
99:88     saturated  saturated pixels of the line
87:76     excluded   pixels left out of the statistics
75:64     flagged    flagged pixels of the line, with pixel or target record
63:0      time       time tag of the line
========= ========== ======================================================================

3.3 Target record
-----------------

A build with TARGETS > 0 writes a target record in the matched-filter modes
(CTRL.DETECT 1 and 2) for every pixel that passes at least one target. It
takes the place of the pixel record, so a pixel never gives two records and
its record still leaves at T_rec(p). The record names the passing target
with the largest f_k = F_k x 2\ :sup:`ev_k - 32`, the lowest k when values
are equal, and carries that f_k rounded to nearest even. In this range the
value is always a normal number or zero. The status bits are those of the
pixel record. Its fields are given below.

========= ========== ======================================================================
Bits      Field      Content
========= ========== ======================================================================
127:126   type       3
125:115   line       line number, bits 10:0
114:112   target     target index k
111       sat        as in the pixel record
110       uncorr     as in the pixel record
109       no_stats   as in the pixel record
108       stale      as in the pixel record
107       host       as in the pixel record
106:96    pixel      pixel index
95:64     value      f_k as IEEE-754 binary32
63:0      time       time tag of the line
========= ========== ======================================================================

The stale, host and window fields of every record of a line are taken from
the active bank in schedule cycle 1 of the line, after a swap at cycle 0
(Inowroclaw-RXD Specification, section 3.1). The host bit of a pixel scored
without statistics is clear. A change of the bank's flags
later in the line, such as the failure of the run that started with the
line, shows from the next line on.

Line numbers count accepted lines from 0 after reset. A statistics restart
restarts block numbering only.

4 Registers
===========

4.1 Access
----------

The register port is an AXI4-Lite slave with one read and one write in
flight. A register write is in force from the third cycle after the cycle in
which it is accepted (section 6), and every rule that samples the register
sees it from then on. Reads of unmapped addresses return 0 with SLVERR.
Writes to read-only registers have no effect and return SLVERR. Reads of CMD and of
the write-only upload windows return 0 with OKAY. The byte strobes are
merged into the registers of the register file, but a write to a unit window
(W_EXP, BANDMAP_b, MASK_w, DIAG_SEL, MU_b, W_e, TARGET_EN, SIG_k_b) passes the whole data word,
so the bytes that are not strobed are written as the master drives them.
Host software must therefore write these windows as whole words. An access
to a unit window that is not answered within 64 cycles ends with SLVERR.
Counters are 32 bits wide and wrap. The configuration registers, the
register of the CMD pulses and the state of both channels are triplicated
(Inowroclaw-RXD Specification, section 7).

4.2 Register map
----------------

The registers are listed below. Offsets are byte addresses.

========== ============== ====== ============ =================================================
Offset     Name           Access Reset        Fields
========== ============== ====== ============ =================================================
0x0000     ID             RO     0x494E5244
0x0004     BUILD0         RO     build        [7:0] DET_BANDS, [11:8] LANES, [16:12] BLOCK_LINES, [20:17] WINDOW_BLOCKS
0x0008     BUILD1         RO     build        [11:0] PIXELS, [24:16] IN_BANDS
0x000C     SLOT_CYCLES    RO     build        SC
0x0010     REC_BASE       RO     build        REC_BASE
0x0014     LINE_MIN       RO     build        LINE_MIN
0x0018     BUILD2         RO     build        [3:0] SEGMENTS, [7:4] RUNS_PER_LINE, [11:8] TARGETS
0x0020     CTRL           RW     0            [0] ENABLE, [1] HOST_MODE, [2] SEGMENTED, [4:3] DETECT, see 4.7
0x0024     CMD            WO     ---          write-one pulses: [0] STATS_RESTART, [1] BANDMAP_COMMIT, [2] MASK_COMMIT, [3] UPLOAD_DONE, [4] WRITER_CLEAR, [5] LOG_CLEAR, [6] SIG_COMMIT
0x0028     STATUS         RO     ---          see 4.3
0x0030     SAT_LEVEL      RW     0x3FFF       [15:0]
0x0034     FLAG_THR_LO    RW     0            d bits 31:0
0x0038     FLAG_THR_HI    RW     0xFFFF       d bits 47:32 in [15:0]
0x003C     EXCL_THR_LO    RW     0            d bits 31:0
0x0040     EXCL_THR_HI    RW     0xFFFF       d bits 47:32 in [15:0]
0x0044     LOAD_SHIFT     RW     8            [5:0]
0x0048     MIN_COUNT      RW     0            [31:0] least window pixel count of a run
0x0050     RING_BASE      RW     0            byte address, bits 3:0 read 0
0x0054     RING_SIZE      RW     0            [31:0] ring size in records, 0 holds the writer idle
0x0058     RING_HEAD      RO     0            [31:0] next record index to be completed
0x005C     RING_TAIL      RW     0            [31:0] next record index the host will read
0x0060     IRQ_STATUS     W1C    0            see 4.4
0x0064     IRQ_ENABLE     RW     0            as IRQ_STATUS
0x0070     LINES_ACC      RO     0            accepted lines
0x0074     LINES_SHORT    RO     0            short lines
0x0078     LINES_LONG     RO     0            long lines
0x007C     LINES_OVERRUN  RO     0            overrun lines
0x0080     LINES_TABLE    RO     0            lines dropped for an uncorrectable table word
0x0084     REC_DROP_FULL  RO     0            records dropped at a full FIFO
0x0088     REC_DROP_UNC   RO     0            records lost to an uncorrectable FIFO word
0x008C     RECORDS        RO     0            records written with an OKAY response
0x0090     PIVOT_FAILS    RO     0            runs stopped by a pivot or range failure
0x0094     BUSY_CYCLES    RO     0            score-lane busy cycles of the last line
0x0098     LINE_PERIOD    RO     0            cycles between the last two accepted last beats
0x009C     FACT_ABORTS    RO     0            runs aborted by an uncorrectable ring or work RAM word
0x00A0     LOW_COUNTS     RO     0            runs ended on a low window count
0x00A4     FACT_RUNS      RO     0            runs that wrote the inactive bank
0x00A8     RANGE_FAILS    RO     0            runs stopped by a range failure, also counted in PIVOT_FAILS
0x00AC     FACT_DISCARDS  RO     0            runs discarded at the end of step 4
0x00B0     FACT_STOPS     RO     0            runs ended in step 5 by HOST_MODE or an open upload
0x00B4     FACT_ABANDONS  RO     0            runs abandoned by a statistics restart
0x00B8     FACT_STARTS    RO     0            runs started
0x00BC     FACT_STATUS    RO     0            [3:0] OUTCOME, [6:4] CAUSE, [10:8] SEGMENT, see 4.6
0x0100     ERR_m          RO     0            for memory m at 0x0100 + 16m: +0 corrected, +4 uncorrectable events, +8 not written back
0x0200     LOG_STATUS     RO     0            [4:0] entries, [8] overflow
0x0240     LOG_i          RO     0            entry i at 0x0240 + 8i: +0 {[31] dbl, [30] lost, [29] sweep, [27:24] memory, [23:20] instance, [9:0] syndrome}, +4 address.
                                              Corrections are logged too. dbl is 1 for an uncorrectable word and 0 for a correction,
                                              lost marks a correction that was not written back, sweep a word found by a walker read,
                                              instance the RAM of the memory (the entry for the ring, 2g + b for a bank, the copy for
                                              a table) and address the word.
0x0400     W_EXP          RW     0            host upload exponent, signed [7:0]
0x0404     UPLOAD_SEG     RW     0            [2:0] segment of the next host upload
0x0500     SEG_STATUS_g   RO     ---          segment g at 0x0500 + 4g, for g < SEGMENTS, see 4.3
0x0600     MF block       ---    ---          matched-filter registers, see 4.7
0x1000     BANDMAP_b      RW     identity     shadow entry b at 0x1000 + 4b: [7:0] first input band, [9:8] width - 1
0x1400     MASK_w         RW     0            shadow word w at 0x1400 + 4w: bit i masks pixel 32w + i
0x2000     RING_DIAG      ---    ---          ring diagnostic window, see 4.5
0x3800     SIG_k_b        RW     ---          shadow signature of target k, band b at 0x3800 + 4(k x DET_BANDS + b), see 4.7
0x4000     MU_b           WO     ---          host mu of band b at 0x4000 + 4b, 16.16
0x8000     W_e            WO     ---          host W entry e at 0x8000 + 4e, [23:0]
========== ============== ====== ============ =================================================

TARGETS is the number of matched-filter target slots of the build, 0 to 8.
A build with TARGETS 0 has no matched-filter register. There CTRL bits 4:3
and CMD bit 6 are ignored and read as 0, and the MF block and SIG_k_b are
unmapped.

A build with TARGETS > 0 adds the matched-filter upload windows in the mu
window (section 4.9).

RUNS_PER_LINE is floor(LINE_MIN / FACTOR_CYCLES), the number of
factorization run slots in a line. CTRL.SEGMENTED selects the segmented mode,
in which each of the SEGMENTS segments of the swath keeps its own statistics
and coefficients. With the bit clear, the registers of release 1.0 read as
they did there. The mode in force changes only at a restart line, as section
6 states, and STATUS.SEGMENTED reports it.

UPLOAD_SEG names the segment whose inactive bank the next host upload fills.
The coefficient banks take its value at the first W, mu or W_EXP write of an
upload, and CMD.UPLOAD_DONE completes the upload for that segment. A write is
refused with SLVERR, and the register keeps its value, when the written word
after the byte strobes is SEGMENTS or more, or when it differs from the held
value while STATUS.UPLOAD_OPEN is set. An upload to a segment that the mode
in force does not use is accepted, and its bank is not swapped in while that
mode lasts.

Memory identifiers m are: 0 row accumulator, 1 transposer, 2 ring, 3 W bank,
4 mu bank, 5 work RAM, 6 event FIFO, 7 band map, 8 mask. The W bank RAM of
bank b and segment g logs instance 2g + b, and the mu bank RAM likewise, so
segment 0 keeps instances 0 and 1. A swept memory
reports a bad word once until its owner rewrites it, and holds up to four
such words at once, released by their own rewrites in any order. ERR_m +4
and the log therefore count bad words rather than reads for the ring, the
banks and the tables. A fifth bad word in one ring entry, bank RAM or table
copy is counted on every read until a held word is rewritten
(Inowroclaw-RXD Specification, section 7).

4.3 Status
----------

The STATUS bits are listed below.

=== ================ ============================================================
Bit Name             Meaning
=== ================ ============================================================
0   READY            table sweep done, sensor port ready
1   BANDMAP_BUSY     from a band-map commit until its check refuses it or its background copy ends
2   MASK_BUSY        from a mask commit until its background copy ends
3   BANDMAP_REFUSED  the last band-map commit was refused, valid once BANDMAP_BUSY is clear
4   TABLE_ERR        an uncorrectable table word was read, until the next commit
5   WRITER_ERR       the writer saw SLVERR or DECERR and stopped
6   WRITER_WAIT      the memory ring has no free space
7   ACTIVE_VALID     the active bank holds valid coefficients
8   ACTIVE_HOST      the active bank came from the host
9   ACTIVE_BANK      index of the active bank
10  PENDING          the inactive bank waits for its swap
11  STALE            the active coefficients are stale
12  UPLOAD_OPEN      a host upload has started and not ended
13  FACT_RUN         a factorization run is in progress
14  LOW_COUNT        the last run ended on a low window count, until the next run starts
15  SEGMENTED        mode in force, that of the last scheduled line, 0 after reset
=== ================ ============================================================

Bits 7 to 11 report segment 0, which is the whole swath in the global mode.
UPLOAD_OPEN reports an upload to any segment.
The state of every segment is read in SEG_STATUS_g, whose fields are listed
below. The words of segments SEGMENTS to 7 are unmapped and return SLVERR.

====== ============ ==============================================================
Bits   Field        Meaning
====== ============ ==============================================================
0      VALID        the active bank of the segment holds valid coefficients
1      HOST         the active bank of the segment came from the host
2      STALE        the active coefficients of the segment are stale
3      PENDING      the inactive bank of the segment waits for its swap
4      ACTIVE_BANK  index of the active bank of the segment
5      FILLED       WINDOW_BLOCKS complete blocks since the segment's last restart
11:8   LIVE_BLOCKS  ring entries that are complete, of the current epoch, in the
                    window of the current block and not dead in the segment, 0 for
                    a segment that the mode in force leaves idle
15:12  OUTCOME      outcome code of the segment's last run (4.6), 0 when none
                    since reset
23:16  TARGETS      target mask of the segment's active half, bit k for target k,
                    0 above TARGETS - 1
31:24  GENERATION   signature generation the active half was formed from
====== ============ ==============================================================

Bits 31:16 read 0 in a build with TARGETS 0.

4.4 Interrupts
--------------

IRQ_STATUS bits are set by hardware events and cleared by writing one.
``o_irq`` is high while any bit of IRQ_STATUS & IRQ_ENABLE is set.

=== ================ ============================================================
Bit Name             Set by
=== ================ ============================================================
0   LINE_DONE        the end of a line schedule
1   LINE_DROP        a short, long, overrun or table drop
2   UNCORR           any uncorrectable memory event
3   WRITER_ERR       an error response on the memory port
4   PIVOT            a pivot or range failure of a factorization run
5   REC_DROP         a record dropped at the FIFO
6   BANDMAP_REFUSED  a refused band-map commit
7   TABLE_ERR        an uncorrectable table word
8   LOW_COUNT        a factorization run ended on a low window count
=== ================ ============================================================

4.5 Ring diagnostic window
--------------------------

The ring diagnostic window reads the entry table and any ring word. Offsets
are relative to 0x2000.

============ ====== ===============================================================
Offset       Access Content
============ ====== ===============================================================
0x000+4e     RO     entry e: [31:30] state (0 free, 1 accumulating, 2 complete, 3 dead), [29:26] epoch, [15:0] block number
0x040+4e     RO     entry e: pixel count of segment 0
0x100        RW     DIAG_SEL: [3:0] entry, [28:16] word; a write starts a read
0x104        RO     DIAG_STATUS: [0] done, [1] the word read is uncorrectable, also when it is held and not reported
0x108        RO     word bits 31:0, then 0x10C to 0x11C for bits 63:32 to 191:160, laid out as in the Inowroclaw-RXD Specification, section 5.5
0x180+4e     RO     entry e: [7:0] dead flag of each segment's region
0x400+32e+4g RO     entry e: pixel count of segment g
============ ====== ===============================================================

Region g of an entry starts at word g x RING_WORDS, so the word field of
DIAG_SEL reaches every word of every region, up to word 4,287 of an entry
with DET_BANDS 64 and SEGMENTS 8. A select whose word is ENTRY_WORDS or
more, or whose entry is ENTRIES or more, is refused with SLVERR and starts
no read. A read of DIAG_SEL returns the last select that was taken. A
diagnostic read of an entry is performed in the next cycle without a scatter
or window access to the entry, ahead of the walker.

The count of a region whose dead flag is set is never used and its value
is not defined. It may read as the count of the block that died or as zero.

4.6 Factorization outcomes
--------------------------

Every factorization run that starts ends with exactly one outcome. FACT_STARTS
counts in the run start cycle, and the outcome is reported in the first cycle
after STATUS.FACT_RUN falls: the outcome's counter increments, FACT_STATUS
takes the outcome code and the cause, and the outcome's interrupt bit is set.
A reset during a run gives no outcome, since it clears the counters and
FACT_STATUS. The outcomes are listed below, with the cycles counted from the
run start as in the Inowroclaw-RXD Specification, section 10.1, where the run
end cycle is 6 + P + C + I + O.

==== ========= =============================================================== ========================= ===================================
Code Outcome   Condition                                                       Counters                  Other effects
==== ========= =============================================================== ========================= ===================================
1    GOOD      step 5 completed and the inactive bank took the result          FACT_RUNS                 bank valid and pending
2    LOW_COUNT window count n < MIN_COUNT or n = 0 after step 1                LOW_COUNTS                STATUS.LOW_COUNT, LOW_COUNT interrupt, statistics restart, or in the segmented mode a restart of the run's segment
3    PIVOT     a pivot P_j <= 0 in step 3                                      PIVOT_FAILS               PIVOT interrupt
4    RANGE     an Lq entry in step 3 or a Wq entry in step 4 out of range      PIVOT_FAILS, RANGE_FAILS  PIVOT interrupt
5    ABORT     a ring error in the repeated pass, or an uncorrectable work     FACT_ABORTS               none
               RAM word
6    DISCARD   HOST_MODE, an open upload or a pending inactive bank in the     FACT_DISCARDS             FACT_STATUS.CAUSE
               last cycle of step 4, 4 + P + C + I
7    STOP      HOST_MODE or an open upload in a cycle of step 5 before the     FACT_STOPS                no further bank write, bank not pending
               run end cycle, or HOST_MODE in the run end cycle
8    ABANDON   a restart line (Inowroclaw-RXD Specification, section 9)        FACT_ABANDONS             nothing written
               begins while the run is in progress
==== ========= =============================================================== ========================= ===================================

A HOST_MODE write counts in these conditions from the cycle in which it is in
force (section 4.1). After a repeated pass of steps 1 and 2 every cycle above
moves by P + 1. The
effects on the banks and the stale flag are those of the Inowroclaw-RXD
Specification, section 10.10.

In the segmented mode each run belongs to one segment. Its outcome is counted
as above, and the bank effects, the pending bank of a DISCARD and the stale
flag concern that segment only.

The FACT_STATUS fields are listed below. All fields are written with every
outcome and hold until the next one.

====== ======= ================================================================
Bits   Field   Content
====== ======= ================================================================
3:0    OUTCOME code of the last outcome, 0 when no run has ended since reset
4      CAUSE   HOST_MODE was set, for OUTCOME = DISCARD, else 0
5      CAUSE   an upload was open, for OUTCOME = DISCARD, else 0
6      CAUSE   the inactive bank was pending, for OUTCOME = DISCARD, else 0
10:8   SEGMENT segment of the run, 0 in the global mode
====== ======= ================================================================

A run always ends before the next line begins (Inowroclaw-RXD
Specification, section 10.1), so ABANDON is not expected in operation. The
engine still abandons and counts a run that a restart line meets.

A DISCARD sets one CAUSE bit for each condition present in the sample cycle,
so several bits can be set together. A run in the run end cycle of which only
an upload is open, with HOST_MODE clear, ends GOOD. In the STOP case with
HOST_MODE set in the run end cycle, the run's last bank writes have been made,
but the bank ignores the run end and stays invalid and not pending.

A run has one outcome even when several events meet in one cycle. A restart
line takes precedence over everything else, then an uncorrectable work RAM
word, then the event of the running step. A pivot failure and a range failure
never meet, because every Lq of column j is checked before the pivot of column
j + 1 is formed. A run start can fall in the outcome cycle of the previous
run, and both are then counted. Because each outcome is counted once,
FACT_STARTS equals the sum of FACT_RUNS, LOW_COUNTS, PIVOT_FAILS, FACT_ABORTS,
FACT_DISCARDS, FACT_STOPS and FACT_ABANDONS, modulo 2\ :sup:`32`, from the
cycle after an outcome until the next run start. RANGE_FAILS is not added,
since PIVOT_FAILS includes it.

4.7 Matched-filter registers
----------------------------

The registers below are mapped in builds with TARGETS 1 to 8. Index k runs
over the target slots 0 to TARGETS - 1, and every word of a higher k is
unmapped, as are the words of the MF block that the table does not list.

============== ====================== ====== ============ ==========================================================
Offset         Name                   Access Reset        Fields
============== ====================== ====== ============ ==========================================================
0x0600         SIG_STATUS             RO     0            [0] PENDING, [1] TABLE_ERR, [15:8] GENERATION
0x0604         TARGET_EN              RW     0            [TARGETS-1:0] shadow enable of each target, in the signature table
0x0620 + 4k    MF_THRESHOLD_k         RW     0x7FFFFFFF   flag threshold of target k, signed 16.16
0x0640 + 4k    MF_EXCL_THRESHOLD_k    RW     0x7FFFFFFF   exclusion threshold of target k, signed 16.16
0x0680 + 16k   MF_NOT_ENABLED_k       RO     0            runs that found target k not enabled
0x0684 + 16k   MF_LOW_Q_k             RO     0            runs whose q_k was too small or not positive
0x0688 + 16k   MF_RANGE_k             RO     0            runs whose filter exponent of target k was out of range
0x068C + 16k   MF_SIG_UNCORR_k        RO     0            runs that read an uncorrectable signature word of target k
0x3800 + 4i    SIG_k_b                RW     ---          shadow signature word i = k x DET_BANDS + b, unsigned 16.16
============== ====================== ====== ============ ==========================================================

CTRL.DETECT selects the detector: 0 RX (the detector of release 1.1), 1
matched filter, 2 RX and matched filter. The value 3 is reserved. A CTRL
write whose DETECT field holds 3 after the byte strobes is refused with
SLVERR, and CTRL keeps all its fields. DETECT, MF_THRESHOLD_k and
MF_EXCL_THRESHOLD_k are sampled together at a line's first beat with the
lead of FLAG_THR (section 6), and hold for that line. The thresholds reset to
the largest value of the format, just below 32768.

The signature words and TARGET_EN are the shadow copy of the signature table
and are reached through its window, so they take whole data words and are
refused with SLVERR while the table is busy. Reads return the shadow. A
signature word is an unsigned 16.16 value in detection-band units, like
MU_b. CMD.SIG_COMMIT swaps the shadow and active copies, with TARGET_EN, at
schedule cycle 0 of the next first line of a block, before that block's
first factorization run. A restart or a change of CTRL.DETECT or
CTRL.SEGMENTED leaves both copies as they are.

The SIG_STATUS fields are listed below.

====== ============ ==============================================================
Bits   Field        Meaning
====== ============ ==============================================================
0      PENDING      a commit waits for the first line of a block
1      TABLE_ERR    an uncorrectable signature word was read, until the next commit
15:8   GENERATION   commits that have taken effect since reset, modulo 256
====== ============ ==============================================================

Each factorization run reports one outcome for every target slot whose filter
it does not form, and the slot's counter increments in that cycle. The slot's
bit of the half's target mask is then clear, and the RX result of the run
stands. The per-target counters wrap and are cleared by reset only, like the
other counters.

4.8 Signature table window
--------------------------

Builds with TARGETS of 1 or more have a signature table, a window of its own
at SIG_BASE (0x3800) on the register port, whose shadow words and target
enables the host writes before CMD.SIG_COMMIT. TARGET_EN at 0x0604 is the
same register. The window is laid out as below, with byte offsets
from the start of the window.

=================== ============== ====== ======= ==================================================
Offset              Name           Access Reset   Description
=================== ============== ====== ======= ==================================================
4 (k x D + b)       SIG_k_b        RW     0       shadow signature of target k, band b, unsigned 16.16
0x0800              TARGET_EN      RW     0       shadow enables, bit k for target k, zero above TARGETS
=================== ============== ====== ======= ==================================================

Accesses to other offsets are refused with SLVERR. Writes to SIG_k_b and
TARGET_EN are refused with SLVERR, and change nothing, from the cycle of
CMD.SIG_COMMIT until the background copy ends after the swap, and SIG_k_b accesses are
refused during the reset sweep. Reads are always answered. A read between
the swap and the end of the background copy can return the word of the
previous table. A read of an uncorrectable word returns SLVERR.

The pending flag, the error flag and the generation of the table are read in
SIG_STATUS (section 4.7).

The copies log events as memory 7, the band map, with instances 2 and 3, so
that the error counters and the log keep the layout of release 1.1. An
uncorrectable word that the background copy reads is logged and written to
the shadow as read, with a new check code, so the host must rewrite it
before the next commit.

4.9 Matched-filter upload
-------------------------

In a build with TARGETS > 0 a host upload also loads the matched filter of
the bank: the coefficients vm_kb, the constants c_k, the exponents ev_k and
the target mask. The windows are listed below. They lie in the mu window
after the band means, take whole words and are write-only like MU_b and W_e.
A write to a target k of TARGETS or more, to a band b of DET_BANDS or more,
or to an offset of the range that is not listed is refused with SLVERR, and
so is every write while HOST_MODE is clear. Reads return 0 with OKAY, as
those of MU_b and W_e do. Any accepted write opens an upload as a W, mu or
W_EXP write does.

===================== ============ ====== ==================================================
Offset                Name         Access Fields
===================== ============ ====== ==================================================
0x4400 + 8k           C_LO_k       WO     bits 31:0 of the constant c_k
0x4404 + 8k           C_HI_k       WO     bits 63:32 of c_k, stores the constant
0x4500 + 4k           EV_k         WO     [7:0] exponent ev_k, signed
0x4580                TARGET_MASK  WO     [TARGETS-1:0] targets valid in the bank
0x4800 + 0x100k + 4b  VM_kb        WO     [23:0] coefficient of target k and band b, signed
===================== ============ ====== ==================================================

Band b's mean and coefficients share one codeword in the mu RAM, so the bank
keeps a staging word of TARGETS coefficients. VM_kb places its value in slot
k of the staging word. MU_b stores mu_b with the whole staging word as word
b and clears the staging word. The band in the VM_kb offset is checked
against DET_BANDS only, and the staging word goes with the next MU write
whatever its band. Host software therefore writes the coefficients of band b
and then MU_b. A constant is staged likewise: C_LO_k loads a 32-bit staging
register, and C_HI_k stores c_k = {C_HI_k, staged low half} as word D + k
and clears the register. EV_k and TARGET_MASK go to the bank's registers at
once. The staging words keep their contents across UPLOAD_DONE and a change
of HOST_MODE.

The first write of an upload clears the bank's target mask, and the bank
then writes zero to every constant word that the host has not written yet,
one word in each cycle without a MU or C_HI store. A constant that the host
has written is skipped. UPLOAD_DONE and clearing HOST_MODE end the zeroing,
so an upload must not end within 2 x TARGETS cycles of its first write,
which no upload that writes its mu words can do. Host software of release
1.0, which writes W, MU_b and W_EXP alone, leaves whole mu words with zero
coefficients, zero constants and no valid target. A host bank carries
signature generation 0.

The outcome of each write order is listed below.

=============================================== ===================================================================
Order                                           Outcome
=============================================== ===================================================================
VM_kb of band b, then MU_b                      word b holds mu_b and those coefficients, the others zero
MU_b alone                                      word b holds mu_b with every coefficient zero
VM_kb after MU_b                                word b keeps a zero coefficient, and VM_kb stays staged for the next MU write, of any band, in this upload or a later one, unless a later VM_k write replaces it
VM_kb twice before MU_b                         the last value is stored
C_LO_k, then C_HI_k                             word D + k holds c_k
C_HI_k alone                                    word D + k holds c_k with its low half zero
C_LO_k after C_HI_k                             the low half stays staged for the next C_HI write, of any target
C_HI_k not written in an upload                 c_k is zero
EV_k or TARGET_MASK written twice               the last value is kept
No TARGET_MASK write in an upload               no target is valid in the bank
Upload opened over a pending bank               the pending flag and the target mask are cleared
=============================================== ===================================================================

5 Memory Ring Protocol
======================

Records are written to a ring of RING_SIZE records of 16 bytes at
RING_BASE. Record index i is at byte address RING_BASE + 16i. The writer
keeps an issue pointer and HEAD, and the host owns TAIL.

* The free space is (TAIL - issue pointer - 1) modulo RING_SIZE.
* A burst is INCR, 16-byte beats, at most 16 beats, never longer than the
  free space, and never crosses a 4 KB boundary or the ring end.
* The issue pointer advances when a burst is issued. HEAD advances when the
  burst's write response arrives, so a record below HEAD is in memory.
* Up to four bursts are in flight on ID 0.
* With no free space the writer waits and STATUS.WRITER_WAIT is set.
* SLVERR or DECERR sets STATUS.WRITER_ERR and IRQ_STATUS.WRITER_ERR, and the
  writer issues nothing more until CMD.WRITER_CLEAR. Bursts already in flight
  complete, and HEAD moves past the failed burst, whose records are counted
  neither as written nor as dropped.
* RING_SIZE = 0 holds the writer idle and parks the issue pointer and HEAD at
  0 once nothing is in flight. A TAIL of RING_SIZE or more leaves no free
  space.

The host reads records from TAIL up to HEAD and then writes TAIL. A void
record (type 0) takes the place of every record that is lost to an
uncorrectable FIFO word, so every issued burst completes without waiting for
new records. The loss is counted in REC_DROP_UNC and in the dropped field of
the next summary.

6 Concurrent Requests
=====================

Wherever two requests can meet on one register, memory or resource, the
outcome is given below. A reset ends at the first clock edge that samples
``i_rst_n`` high, and the first cycle after reset is the cycle that follows
that edge.

A register write is accepted in the cycle of the later of its AW and W
handshakes, and a first beat in the cycle of its own handshake. A table
commit takes effect at the first beat that comes at least N cycles after
the CMD write is accepted, and every line from that first beat on uses the
new copy. A commit accepted fewer than N cycles ahead of a first beat,
including one in the same cycle, takes effect at the following first beat.
The lead N of each table is given below.

========== ================= ===================================================
Table      N                 Cause of the lead
========== ================= ===================================================
Mask       3                 the command register and the table's pending state
Band map   DET_BANDS + 5     the commit check reads every entry of the shadow copy
========== ================= ===================================================

The band-map lead is 69 cycles at DET_BANDS = 64. Each host read of the
band-map window that reaches the table while the check runs delays the
check, and so the lead, by one cycle. CMD.STATS_RESTART has a lead of 2
cycles on the same terms, and it marks the first accepted line whose first
beat meets that lead. FLAG_THR, EXCL_THR, SAT_LEVEL and CTRL.ENABLE have a
lead of 3 cycles, and a line uses the values that are in force at its first
beat. The table copies are swapped at every first beat on the sensor port,
also that of a line that is later dropped or is discarded while
CTRL.ENABLE is clear, and a line in progress keeps the copy it started with.
A refused band map is never swapped in and does not restart the statistics.

The outcomes of requests that meet are listed below.

======================================================= ==============================================================
Case                                                    Outcome
======================================================= ==============================================================
Host clear and hardware set of one IRQ_STATUS bit       the bit stays set
Host read of a counter in the cycle it increments       the read returns the old value, the increment is kept
Run outcome in the cycle of a run start                 both are counted, and a low count sets STATUS.LOW_COUNT
TAIL write while a burst is being sized                 sizing samples TAIL once, the new TAIL counts from the next burst
Table commit in the cycle of a first beat               the commit takes effect at the following first beat
Table commit 1 to N - 1 cycles ahead of a first beat    the commit takes effect at the following first beat
MASK_COMMIT and BANDMAP_COMMIT in one write             each table meets its own lead, so a write 3 to DET_BANDS + 4 cycles ahead of a first beat swaps the mask there and the band map at the following first beat
Table write while the table is busy                     refused with SLVERR, the table is unchanged
Signature write from SIG_COMMIT to the end of the copy  refused with SLVERR, the shadow table and TARGET_EN are unchanged
SIG_COMMIT while a signature commit waits               the same commit, one swap and one generation step
SIG_COMMIT in the cycle of the signature swap           joins the commit that takes effect, since the shadow cannot change while it waits
SIG_COMMIT while SIG_BUSY is set                        waits for the first line of a block after the copy ends
Band-map commit while the band map is busy              refused, BANDMAP_REFUSED set, the table is unchanged
Mask commit while the mask is busy                      ignored, the table is unchanged
Host bank write 0 to 3 cycles before a swap             the write goes to the bank that is inactive after the swap, and a pending bank is swapped in whole
Upload started while the inactive bank is pending       the pending and valid flags are cleared, nothing is swapped in
CMD.UPLOAD_DONE 0 to 3 cycles before a swap             the upload's bank is swapped in at the next block
STATS_RESTART and BANDMAP_COMMIT in one write           one restart, at the first line under the new band map, when both leads are met at the same first beat, else the line that meets only the restart's lead restarts under the old band map and the first line under the new one restarts again
Statistics restart while a factorization run is going   the run is abandoned at the first line under the new configuration, nothing is written, FACT_ABANDONS counts
CTRL.SEGMENTED change with a lead of 2 cycles or more   the first accepted line whose first beat meets the lead of CMD.STATS_RESTART sees the new value, and restarts in the new mode if it differs from the mode in force
CTRL.SEGMENTED change 0 or 1 cycle before a first beat  that first beat sees the old value, and the following first beat sees the change
CTRL.SEGMENTED written back before a line saw it        no restart, the mode in force is unchanged
CTRL.SEGMENTED change seen by a line that is dropped    the mode in force is unchanged, and the next accepted line that sees the change restarts
CTRL.SEGMENTED change and STATS_RESTART at one line     one restart line, in the new mode
UPLOAD_DONE before a CTRL.SEGMENTED change              the host bank of that upload is invalidated at the restart line of the change, and a host bank whose UPLOAD_DONE follows the CTRL write is kept
UPLOAD_SEG change while an upload is open               refused with SLVERR, the register and the upload's segment are unchanged
CTRL write with DETECT 3                                refused with SLVERR, every CTRL field is unchanged
DETECT or MF threshold write short of its lead          the line of the first beat that it misses keeps the old value, and the next line sees the new one
UPLOAD_SEG write just before the first upload write     the upload takes the new segment, because the register port takes one write at a time
HOST_MODE set while a run writes the inactive bank      the remaining writes and the end of the run are ignored, the bank stays invalid, FACT_STOPS counts
HOST_MODE, an open upload or a pending bank at step 5   the run result is discarded without a failure, FACT_DISCARDS counts (Inowroclaw-RXD Specification, section 10.10)
Register access in the first cycle after reset          accepted at the end of that cycle and answered normally
Register access during the table sweep                  accepted, table writes are refused while busy
Sensor beat in the first cycle after reset              not accepted: tready stays low until the sweep ends
======================================================= ==============================================================
