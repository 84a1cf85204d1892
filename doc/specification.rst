=====================================
Inowroclaw-RXD Specification
=====================================

1 Design
========

Inowroclaw-RXD flags spectrally anomalous pixels of a pushbroom hyperspectral
imager with a global RX detector. Each pixel is binned into a vector x of
D = DET_BANDS detection bands and scored as d = \|W(x - mu)\|\ :sup:`2`, where
mu is the background mean and W = L\ :sup:`-1` is the inverse of the lower
Cholesky factor of the loaded background covariance. Background statistics
are kept per block of BLOCK_LINES accepted lines in a ring of block entries,
and W and mu are replaced once per block by a ping-pong swap of two
coefficient banks.

The block has one clock (``i_clk``) and one synchronous active-low reset
(``i_rst_n``). There is no clock-domain crossing. Every memory is a
single-port SRAM behind a SECDED wrapper. Records leave the block at a cycle
fixed by build parameters and the pixel index alone.

The on-board factorization engine is not part of this release. Coefficients
reach the score engine only through the host upload (host-loaded mode,
section 8). Block statistics are accumulated and held in the ring, and they
can be read through the ring diagnostic window.

1.1 Build parameters
--------------------

The parameters below are set at build time.

============== ======= ===============================
Parameter      Default Range
============== ======= ===============================
PIXELS         1024    16 to 2048, multiple of 4
IN_BANDS       256     8 to 256, at least DET_BANDS
DET_BANDS (D)  64      8 to 64, multiple of 4
LANES          4       1 to 8
BLOCK_LINES    8       2 to 16
WINDOW_BLOCKS  8       2 to 8
FIFO_WORDS     256     event FIFO depth in words of two records
============== ======= ===============================

1.2 Derived constants
---------------------

The constants below follow from the build parameters. T = D(D+1)/2 is the
number of entries of a triangle.

=================== ======================================================== ===========
Constant            Formula                                                  Default
=================== ======================================================== ===========
W_WORDS             ceil(T / 4)                                              520
RING_WORDS          W_WORDS + D/4                                            536
WPB                 largest over s of ceil(((s x LANES) mod 4 + LANES) / 4)  1
SLOTS               ceil(PIXELS / LANES)                                     256
SC (SLOT_CYCLES)    max(W_WORDS + D/4 + 4, RING_WORDS + 5, D x WPB + 10)     541
LANE_D              W_WORDS + D/4 + 8                                        552
REC_BASE            10 + 2 x SC + 3 + LANE_D + 3                             1,642
SCAT_OFF            3 + LANE_D + LANES + 4                                   563
SCHED_CYCLES        (SLOTS + 2) x SC + SCAT_OFF + 8                          140,141
FACTOR_CYCLES       floor(D\ :sup:`3` / 3) + 16 x T + 4096                   124,757
LINE_MIN            max(SCHED_CYCLES, FACTOR_CYCLES)                         140,141
T_SUM               REC_BASE + SC x (SLOTS - 1) + LANES + 2                  139,603
=================== ======================================================== ===========

The lane count is sized with the throughput inequality for parallel
processing-element groups of "Scalable VLSI Architecture for Variable Block
Size Integer Motion Estimation in H.264/AVC", section 5.2: LANES must be at
least PIXELS x SC / 177,667, the line period in cycles. At the default build
that is 3.12, so 4 lanes are used.

WPB is 1 for LANES of 1, 2 and 4, 2 for 3, 5, 6 and 8, and 3 for 7. The
three terms of SC are the score lane (transform, norm and four cycles of
slack), the scatter read-modify-write (every ring word once per slot plus
five cycles of latency) and the transposer port (WPB words of every band
plus the feed latency). FACTOR_CYCLES is the budget that the factorization
engine must meet, including one restart.

The following table gives the constants for the builds that the tests use.

======================================= ===== ======== ========== ========
Build (PIXELS/IN_BANDS/D/LANES/BL/WB)   SC    REC_BASE SCHED      LINE_MIN
======================================= ===== ======== ========== ========
default (1024/256/64/4/8/8)             541   1,642    140,141    140,141
small (16/16/8/4/2/2)                   18    71       146        4,842
odd (20/13/12/3/3/3)                    34    115      355        5,920
min (16/8/8/1/2/2)                      18    71       359        4,842
max (2048/256/64/8/16/8)                541   1,642    140,145    140,145
======================================= ===== ======== ========== ========

2 Data Flow
===========

Data flows from the sensor stream through binning and the transposer into
the score lanes, and from there to the record former and the event writer.
The same pixel vectors feed the scatter lanes, whose block statistics go to
the statistics ring.

.. code-block:: text

   sensor ──> ingest ──> transposer ──> score engine ──> record former ──> record tap
   time tag ─>  (row       (2 banks)     (LANES lanes)        │  include       │
               accumulator)                 ^                 v                v
                                            │        scatter accumulator  event writer ──> AXI4 ring
                                       coefficient          │
                                       banks (W, mu)        v
                                            ^         statistics ring
   AXI4-Lite ──> register file (TMR) ───────┘         (WINDOW_BLOCKS + 2)
                 sequencer (TMR)     error log ──> o_irq

3 Timing
========

3.1 Line schedule
-----------------

A line is accepted when its last beat arrives with the expected count, no
framing error, no uncorrectable table word, and at least LINE_MIN cycles
after the last beat of the previous accepted line. Cycle 0 of its schedule
comes exactly 10 cycles after the last beat. The schedule is a run of slots
of SC cycles, numbered q = 0, 1, ... from cycle 0, and schedule cycle
c = q x SC + cyc.

The work of one slot is listed below. Lane k owns the pixels p with
p mod LANES = k, and pixel slot s holds pixels s x LANES to
s x LANES + LANES - 1.

=============== ================================================================
Unit            Work in schedule slot q
=============== ================================================================
Feed            loads pixel slot q (q < SLOTS): band b, word i read at
                q x SC + b x WPB + i, mu of band b read at q x SC + b x WPB
Score lanes     transform of pixel slot q - 1 (1 <= q <= SLOTS): W word w read
                at q x SC + w, lane k starts at q x SC + 3 + k
Score lanes     norm of pixel slot q - 2 at lane cycles W_WORDS to
                W_WORDS + D/4 - 1, d at lane cycle LANE_D
Record former   record of pixel slot q - 2, 3 cycles after its d
Scatter lanes   pixel slot q - 2, from q x SC + SCAT_OFF, SC cycles
=============== ================================================================

Nothing in the schedule waits on data, memory errors, register writes or the
event writer.

3.2 Record latency
------------------

W is passed from lane to lane through one register per lane, so lane k runs
k cycles behind lane 0. The record of pixel p appears on the record tap at

    T_rec(p) = REC_BASE + SC x floor(p / LANES) + (p mod LANES)

cycles after the cycle of the line's last beat (the handshake cycle with
``tlast`` counts as cycle 0). The line summary appears at T_SUM. A record
enters the event FIFO one cycle after the tap.

3.3 Minimum line period
-----------------------

A line whose last beat comes less than LINE_MIN cycles after the last beat
of the previous accepted line is dropped as an overrun and counted. Two
schedules therefore never overlap. At the default build LINE_MIN is 140,141
cycles, under the 150,000-cycle limit and the 177,667-cycle line period of
3,000 lines per second at 533 MHz.

3.4 Blocks and the window
-------------------------

Accepted lines are numbered from 0 after reset. Blocks are numbered from 0
after reset or a statistics restart, and a line belongs to block
floor(n / BLOCK_LINES) where n counts accepted lines since the restart. Block
k is scored with W and mu computed from blocks k - WINDOW_BLOCKS - 1 to
k - 2. The banks swap only at cycle 0 of the first line of a block, and only
when the inactive bank is pending.

4 Number Formats
================

4.1 Formats between units
-------------------------

The formats below hold between units. Every rounding is stated, and the
reference model follows them bit for bit.

============= ==========================================================
Quantity      Format
============= ==========================================================
Sample        16-bit container, 14 significant bits
x             binned sum of 1 to 4 samples, 16-bit unsigned, truncated
mu            unsigned, 16 integer and 16 fraction bits
z             x x 2\ :sup:`16` - mu, signed, 33 bits
zm            z >>> s, 25-bit signed, one shift s per pixel
W             24-bit signed mantissas, one signed 8-bit exponent per bank
acc           exact dot product, 56-bit signed
ym            acc >>> t, 25-bit signed, one shift t per row
d             unsigned, 32 integer and 16 fraction bits, saturating
Score         d x 2\ :sup:`-16` as IEEE-754 binary32, round to nearest even
Statistics    48-bit unsigned integers
============= ==========================================================

4.2 Score computation
---------------------

The score of a pixel is computed in the steps below, where bitlen(0) = 0 and
bitlen(v) = floor(log2 v) + 1.

1. z_j = x_j x 2\ :sup:`16` - mu_j for every band j.
2. s = max(0, bitlen(max_j \|z_j\|) - 24), zm_j = floor(z_j / 2\ :sup:`s`).
3. acc_i = sum over j <= i of wm_ij x zm_j, exact.
4. t_i = max(0, bitlen(\|acc_i\|) - 24), ym_i = floor(acc_i / 2\ :sup:`t_i`).
5. e_i = 2 (t_i + ew + s) - 16. term_i = ym_i\ :sup:`2` x 2\ :sup:`e_i` when
   e_i >= 0, else floor(ym_i\ :sup:`2` / 2\ :sup:`-e_i`).
6. d = min(2\ :sup:`48` - 1, sum of term_i).

W is stored as a packed lower triangle in row-major order, (0,0), (1,0),
(1,1), (2,0) and so on. Entry e sits in W word floor(e / 4), bits
24 (e mod 4) + 23 to 24 (e mod 4), and entries past T are zero. A word can
hold the end of one row and the start of the next.

When a W or mu read for a pixel comes from a bank that is not valid, or hits
an uncorrectable error, the operands of that pixel are zero, d = 0, and the
pixel carries the no-statistics bit.

4.3 Flags and exclusion
-----------------------

A pixel is flagged when d >= FLAG_THRESHOLD and the pixel is not masked. A
pixel is excluded from the statistics when it is saturated, masked, hit by
an uncorrectable error, or scored with statistics and d >= EXCL_THRESHOLD.
Both thresholds use the format of d and are sampled at the first beat of the
line.

5 Units
=======

5.1 Ingest
----------

``o_s_axis_tready`` is low in reset and while the reset sweep writes the
default tables, and high from then on. A line has IN_BANDS x PIXELS / 4
beats in band-major order, four pixels per beat. A line that ends early
(``tlast`` early, or a new first beat) is dropped as short, and a first beat
that cuts a line short starts the next line. A line that passes its count
without ``tlast`` is dropped as long. After a drop, beats are discarded until
the next first beat. While CTRL.ENABLE is clear, lines are discarded without
counts.

A sample at or above SAT_LEVEL, or with bit 14 or 15 set, marks its pixel
saturated for the line. Only samples of input bands inside a bin count. The
time tag, the thresholds and SAT_LEVEL are sampled at the first beat.

The band map gives each detection band a first input band and a width of 1
to 4. Runs must be in increasing order, must not overlap and must lie inside
IN_BANDS. Input bands outside every run are discarded. The band map and the
bad-column mask are separate tables, each with an active and a shadow copy.
The host writes the shadow copy, and a commit swaps the copies at the next
first beat. A background copy then refreshes the new shadow from the new
active copy. A table is busy from its commit until the background copy ends,
and host writes to a busy table are refused with SLVERR. A band-map commit to
a busy table is refused and sets BANDMAP_REFUSED, and a mask commit to a busy
table is ignored. In both cases the table is unchanged. An invalid band map
is refused at its commit and the previous map stays in force. A band-map
commit that takes effect restarts the statistics (section 9).

Bins are summed in a row accumulator of two banks used in turn. A word holds
four 16-bit partial sums, a saturation bit per pixel and an uncorrectable
flag, so the marks survive every band of a bin. Each bank is
split into two RAMs at half the words in use, so the tail writes of one band
and the head reads of the next fall on different RAMs. Where half a band is
shorter than the write pipeline (PIXELS below 24), every word has its own
RAM. The read of a word comes three cycles before its write and a band is at
least four beats long, so the next band never reads a word whose sum is still
in the pipeline. No RAM ever sees two accesses in one cycle.

The last band of a bin writes a transposer word. The word layout is given
below.

========= ============================================================
Bits      Field
========= ============================================================
63:0      four binned samples, pixel 4j + n in bits 16n + 15 to 16n
67:64     saturated, one bit per pixel
71:68     uncorrectable row-accumulator read, one bit per pixel
75:72     masked, one bit per pixel
========= ============================================================

5.2 Transposer
--------------

The transposer has two banks of D x PIXELS/4 words. Ingest writes one bank
while the feed reads the other. The ingest toggles its write bank after each
accepted line, and the feed reads the bank of the line whose schedule runs.
A dropped line leaves the read bank untouched. For each slot, the feed reads
the WPB words of every band that hold the slot's pixels and mu of the band,
and passes x and mu along the lane chain. Status bits are ORed over all bands
of a pixel, and an uncorrectable transposer read marks the word's pixels.

5.3 Score engine
----------------

Each lane has four 25 x 25 signed multipliers with two pipeline stages. Every
cycle of the transform the active bank delivers one W word of four
mantissas. The norm of the previous slot's pixel uses the same multipliers
for D/4 cycles of each slot. The cycles of a slot in which the W bank is not
read are free for scrub write-backs and the walker.

5.4 Record former
-----------------

Every flagged pixel gives one pixel record on the record tap, and every
accepted line gives one summary record. Corrected single-bit errors appear in
no record. The layouts are given in the Inowroclaw-RXD Interface
Specification, section 3.

5.5 Scatter accumulator and statistics ring
-------------------------------------------

Each scatter lane forms the T products x_i x_j of its pixel, four per cycle,
in ring word order. An adder tree sums the products of all lanes, and the
sum is added to the block's running entry word, followed by the band sums in
the last D/4 words. An excluded pixel contributes zero. The block is
accumulated by reading every word once per slot from one ring entry and
writing the new word to a second entry, and the two entries swap roles each
slot.

The ring has WINDOW_BLOCKS + 2 entries of RING_WORDS words of four 48-bit
values. At cycle 0 of the first line of block k, every entry that holds a
block older than k - WINDOW_BLOCKS is freed and two free entries become the
accumulating pair. At the end of the last scatter slot of the block's last
line, the entry written last becomes complete and its partner is freed.
Between these two points the ring can hold WINDOW_BLOCKS + 1 complete
entries. Word w < W_WORDS holds the sums of x_i x_j for packed entries
e = i(i+1)/2 + j at word floor(e / 4), value e mod 4. The last D/4 words hold
the band sums. The count, block number, state (free, accumulating, complete
or dead) and epoch of every entry are held in triplicated registers. The
window is never kept as a running sum.

5.6 Coefficient banks
---------------------

Each of the two banks has a W RAM (W_WORDS words of four 24-bit mantissas)
and a mu RAM (D words of 32 bits), and an exponent, a source (on-board or
host), a valid flag, a pending flag and a stale flag in triplicated
registers. The active bank is read only by the score engine and the feed.
The banks swap at cycle 0 of the first line of a block when the inactive bank
is pending, and the swap clears the flag.

5.7 Event writer
----------------

The event FIFO is a single-port SRAM of FIFO_WORDS words, each holding two
records as two separate SECDED codewords, with a staging register on each
side. A record that finds the FIFO full is dropped and counted. The AXI4
master writes INCR bursts of up to 16 beats that never cross a 4 KB boundary
or the ring end, with up to four bursts in flight on one ID. The protocol is
given in the Inowroclaw-RXD Interface Specification, section 5.

6 Memories
==========

The table lists the SRAMs of the default build. Every memory has a Hsiao
SECDED code and a read latency of two cycles.

================ ===== ================== ========== ============ =======
Memory           Count Words x data bits  Code bits  Write-back   Swept
================ ===== ================== ========== ============ =======
Row accumulator  4     128 x 69           8          no           no
Transposer bank  2     16,384 x 76        8          yes          no
Ring entry       10    536 x 192          9          complete     complete
W bank           2     520 x 96           8          yes          valid
mu bank          2     64 x 32            7          yes          valid
Event FIFO       1     256 x 2 x 128      2 x 9      no           no
Band map table   2     64 x 10            5          yes          yes
Mask table       2     32 x 32            7          yes          yes
================ ===== ================== ========== ============ =======

After a single-bit error the wrapper holds the corrected word and address
and writes them back in the next cycle that its owner leaves free. An owner
write to the held address cancels the write-back, so stale data never
replaces newer data. A correction that finds the holding register full is
counted as not written back. Swept memories are read word by word in free
cycles by a walker of their own.

7 Errors
========

Each event has one defined action. A single-bit error in any memory is
corrected on the read and changes no output bit and no cycle. The actions for
the other events are listed below.

================================================ ==============================================================
Event                                            Action
================================================ ==============================================================
Uncorrectable row accumulator or transposer word the word's pixels are marked uncorrectable and excluded
Uncorrectable W or mu word in the active bank    bank invalid for the rest of the block, pixels scored without statistics
Uncorrectable word in a complete ring entry      entry dead, dropped from every window with its count
Uncorrectable word in the accumulating entry     the block is dead
Uncorrectable FIFO word                          void record written in its place, counted as dropped
Uncorrectable table word                         line dropped and counted, table error status until the next commit
Short, long or overrun line                      line dropped and counted, resync at the next first beat
Invalid band map commit                          refused, error status
Band-map commit while busy                       refused, error status
Mask commit while busy                           ignored
Table write while busy                           refused with SLVERR
FIFO full                                        record dropped and counted
Memory ring full                                 writer waits
AXI4 error response                              writer stops, error status, interrupt
================================================ ==============================================================

Every uncorrectable event is logged, counted and raises an interrupt when
enabled.

8 Host-Loaded Mode
==================

While CTRL.HOST_MODE is set, host writes of W, mu and the W exponent reach
the inactive bank at once. The first write of an upload clears the inactive
bank's pending and valid flags, so a half-written bank is never swapped in.
CMD.UPLOAD_DONE marks the bank valid, pending and host-sourced. The bank is
then swapped in at the first line of the next block, or at line 0 when the
upload ends before the first line. A W entry e is staged, and the W word
floor(e / 4) is written when e mod 4 = 3 or e = T - 1, so the four entries of
a word must be written in one group. Host writes to the banks are refused
while HOST_MODE is clear. A pixel record carries the host-loaded bit when
the pixel was scored with valid coefficients from the host. The bit and the
no-statistics bit are never set together, so a host bank that turns invalid
after an uncorrectable word gives records with no-statistics and without the
host-loaded bit.

9 Reset and Reconfiguration
===========================

Reset clears all control state, empties the ring, invalidates both banks,
restarts line numbering, and runs the table sweep before the sensor port
becomes ready. A statistics restart from CMD.STATS_RESTART, or a band-map
commit that takes effect, marks the next accepted line as the first under a
new configuration. At cycle 0 of that line the ring is emptied, on-board
banks are invalidated, block numbering restarts with that line, and the
epoch moves on, so a block from the old configuration is discarded rather
than completed. Host banks are kept. A line already in its schedule completes
under its own configuration. Thresholds, SAT_LEVEL and the mask take effect
at the next first beat without a restart.

10 Planned Units
================

The following rules bind the units that are not built yet.

* The factorization engine starts a run at cycle 0 of the first line of each
  block, after the swap, and writes the inactive bank within FACTOR_CYCLES.
* Before factorizing, the engine compares the window's pixel count with
  MIN_COUNT. A lower count starts the statistics restart of section 9 and
  raises status, so a sudden change of background cannot lock the detector
  onto its old statistics. A non-positive pivot in a populated window keeps
  the previous W and raises status.
