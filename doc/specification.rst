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

Coefficients come from the on-board factorization engine, which turns the
window of block statistics into W and mu once per block (section 10), or from
the host in host-loaded mode (section 8).

In the segmented mode (section 11) the swath is split across track into
segments of contiguous pixels, each with its own statistics, window, runs, W
and mu. The sections before section 11 describe the global mode, in which one
segment covers the whole swath.

In the matched-filter mode (section 12) every pixel is also scored against up
to TARGETS target signatures that the host uploads, and a pixel that matches
a target gives a target record.

1.1 Build parameters
--------------------

The parameters below are set at build time.

============== ======= ============================================================
Parameter      Default Range
============== ======= ============================================================
PIXELS         1024    16 to 2048, multiple of 4
IN_BANDS       256     8 to 256, at least DET_BANDS
DET_BANDS (D)  64      8 to 64, multiple of 4
LANES          4       1 to 8
BLOCK_LINES    8       2 to 16
WINDOW_BLOCKS  8       2 to 8
FIFO_WORDS     256     event FIFO depth in words of two records
SEGMENTS       4       1 to 8, see section 11.1
TARGETS        0       0 to 8, not yet a top-level parameter, see section 12.7
============== ======= ============================================================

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
SC (SLOT_CYCLES)    max(W_WORDS + D/4 + 6, RING_WORDS + 6, D x WPB + 10)     542
LANE_D              W_WORDS + D/4 + 10                                       546
REC_BASE            10 + 2 x SC + 3 + LANE_D + 3                             1,646
SCAT_OFF            3 + LANE_D + LANES + 4                                   557
SCHED_CYCLES        (SLOTS + 2) x SC + SCAT_OFF + 8                          140,401
FACTOR_CYCLES       floor(D\ :sup:`3` / 3) + 16T + 4096 + TARGETS x Phi(D)   124,757
LINE_MIN            max(SCHED_CYCLES, FACTOR_CYCLES)                         140,401
RUNS_PER_LINE       floor(LINE_MIN / FACTOR_CYCLES)                          1
ENTRY_WORDS         SEGMENTS x RING_WORDS                                    2,144
T_SUM               REC_BASE + SC x (SLOTS - 1) + LANES + 2                  139,862
=================== ======================================================== ===========

The lane count is sized with the throughput inequality for parallel
processing-element groups of "Scalable VLSI Architecture for Variable Block
Size Integer Motion Estimation in H.264/AVC", section 5.2: LANES must be at
least PIXELS x SC / 177,667, the line period in cycles. At the default build
that is 3.12, so 4 lanes are used.

WPB is 1 for LANES of 1, 2 and 4, 2 for 3, 5, 6 and 8, and 3 for 7. The
three terms of SC are the score lane (transform, norm and six cycles of
slack), the scatter read-modify-write (every ring word once per slot plus
six cycles of latency) and the transposer port (WPB words of every band
plus the feed latency). The lane multipliers take MUL_LAT = 4 cycles, so
the score-lane slack is MUL_LAT + 2 = 6 cycles and the norm pipeline in
LANE_D is MUL_LAT + 6 = 10 cycles. FACTOR_CYCLES is the budget that the
factorization engine must meet, including one restart, and Phi(D) is the
length that every target slot adds to a run (section 10.9). The defaults
are those of TARGETS 0.

The following table gives the constants for the builds that the tests use.

======================================= ===== ======== ========== ========
Build (PIXELS/IN_BANDS/D/LANES/BL/WB)   SC    REC_BASE SCHED      LINE_MIN
======================================= ===== ======== ========== ========
default (1024/256/64/4/8/8)             542   1,646    140,401    140,401
small (16/16/8/4/2/2)                   18    73       148        4,842
odd (20/13/12/3/3/3)                    34    117      357        5,920
min (16/8/8/1/2/2)                      18    73       361        4,842
max (2048/256/64/8/16/8)                542   1,646    140,405    140,405
======================================= ===== ======== ========== ========

2 Data Flow
===========

Data flows from the sensor stream through binning and the transposer into
the score lanes, and from there to the record former and the event writer.
The same pixel vectors feed the scatter lanes, whose block statistics go to
the statistics ring. The factorization engine reads the window from the ring
and writes W and mu to the inactive coefficient bank.

.. code-block:: text

   sensor ──> ingest ──> transposer ──> score engine ──> record former ──> record tap
   time tag ─>  (row       (2 banks)     (LANES lanes)        │  include       │
               accumulator)                 ^                 v                v
                                            │        scatter accumulator  event writer ──> AXI4 ring
                                       coefficient          │
                                       banks (W, mu)        v
                                            ^         statistics ring
                                            │         (WINDOW_BLOCKS + 2)
                                     factorization <────────┘
                                     engine (work RAM)
   AXI4-Lite ──> register file (TMR)   sequencer (TMR)   error log ──> o_irq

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

The stale, host and window fields of a line's pixel records and of its line
summary are taken once per line, from the flags of the active bank as they
stand in schedule cycle 1. That cycle follows a swap at cycle 0, so a line
that swaps carries the flags of the new bank. A flag that changes later in
the line shows from the next line on. The host bit of a pixel record is set
when the bank is valid and came from the host and the pixel is scored with
statistics, so it is never set together with the no-statistics bit. The
summary's host bit is set when a pixel of the line carries it. The window field is the bank's window mask
when the bank is valid and came from a run, and 0 otherwise. The
no-statistics bit is decided for each pixel (section 4.2).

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
schedules therefore never overlap. At the default build LINE_MIN is 140,401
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
that cuts a line short starts the next line. A line whose last beat comes
without ``tlast`` is dropped as long at that beat. After a drop, beats are
discarded until the next first beat. CTRL.ENABLE is sampled at a line's first
beat, and a line that finds it clear is discarded without counts.

A sample at or above SAT_LEVEL, or with bit 14 or 15 set, marks its pixel
saturated for the line. Only samples of input bands inside a bin count. The
time tag, the thresholds and SAT_LEVEL are sampled at the first beat.

The band map gives each detection band a first input band and a width of 1
to 4. Runs must be in increasing order, must not overlap and must lie inside
IN_BANDS. Input bands outside every run are discarded. The band map and the
bad-column mask are separate tables, each with an active and a shadow copy.
The host writes the shadow copy, and a commit swaps the copies at the next
first beat that comes at least the table's commit lead after the CMD write.
The lead is longer for the band map, because its check reads every entry of
the shadow copy before the swap. The leads are given in the Inowroclaw-RXD
Interface Specification, section 6. A background copy then refreshes the new
shadow from the new active copy. A table is busy from its commit until the
background copy ends, and host writes to a busy table are refused with
SLVERR. A band-map commit to a busy table is refused and sets
BANDMAP_REFUSED, and a mask commit to a busy table is ignored. In both cases
the table is unchanged. An invalid band map is refused at its commit and the
previous map stays in force. A band-map commit that takes effect restarts
the statistics (section 9).

Bins are summed in a row accumulator of two banks used in turn. A word holds
four 16-bit partial sums, a saturation bit per pixel and an uncorrectable
flag, so the marks survive every band of a bin. Each bank is
split into two RAMs at half the words in use, so the tail writes of one band
and the head reads of the next fall on different RAMs. Where half a band is
shorter than the write pipeline (PIXELS below 24), every word has its own
RAM. The read of a word comes three cycles before its write and a band is at
least four beats long, so the next band never reads a word whose sum is still
in the pipeline. No RAM ever sees two accesses in one cycle.

The last band of a bin writes a transposer word. The layouts of the row
accumulator and transposer words are given in section 6.2.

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

Each lane has four 25 x 25 signed multipliers with four pipeline stages
(Booth recoding, partial products and carry-save tree, and the final add in
two parts). Every cycle of the transform the active bank delivers one W word
of four mantissas. The norm of the previous slot's pixel uses the same multipliers
for D/4 cycles of each slot. The cycles of a slot in which the W bank is not
read are free for scrub write-backs and the walker.

In a build with targets each lane also has one 16 x 24 multiplier of MUL_LAT
stages per target, which forms x_b x vm_kb while the vector is loaded, the
coefficients coming with mu_b in the mu word of band b. The products are
summed exactly in carry-save form, and the constant c_k, read from mu word
D + k at slot cycle (D - 1) x WPB + 1 + k of the feed slot, is folded in
after the last band to give F_k = 2\ :sup:`16` acc_k - c_k. F_k waits in the
lane with the target mask and exponents ev_k of the half, which come with
W word 0 of the pixel's transform, and all three reach the record former in
the cycle of d. A pixel that read a bad mu or constant word, or that does
not exist, gives F_k = 0 and no valid target.

5.4 Record former
-----------------

Every flagged pixel gives one pixel record on the record tap, and every
accepted line gives one summary record. Corrected single-bit errors appear in
no record. The layouts are given in the Inowroclaw-RXD Interface
Specification, section 3.

In a build with TARGETS > 0 the record former receives, with each d, the
values F_k, the target-valid mask and the exponents ev_k of the pixel's
half, and takes CTRL.DETECT and the thresholds MF_THRESHOLD_k and
MF_EXCL_THRESHOLD_k with the line. In the matched-filter modes (1 and 2) a
pixel passes target k when k is valid, the pixel is not masked and
floor(F_k / 2\ :sup:`16 - ev_k`) >= MF_THRESHOLD_k, which is the exact
form of f_k >= MF_THRESHOLD_k / 2\ :sup:`16`. A pixel that passes a target
gives a target record for the largest passing f_k, compared exactly across
exponents, instead of a pixel record. In mode 1 no pixel record is written,
and in mode 2 a pixel that passes no target gives the usual pixel record
when d passes. A valid target with f_k at or above MF_EXCL_THRESHOLD_k
excludes the pixel from the statistics in both modes, in addition to the
rules of mode 0. The compares, the choice and the rounding are pipelined
within RECF_LAT and EXCL_LAT, so no record, include or summary cycle moves.

5.5 Scatter accumulator and statistics ring
-------------------------------------------

Each scatter lane forms the T products x_i x_j of its pixel, four per cycle,
in ring word order. The products of all lanes are summed in carry-save
form, and the sum is added to the block's running entry word in two halves,
followed by the band sums in the last D/4 words. An excluded pixel contributes zero. The block is
accumulated in the accumulating pair of ring entries. A slot reads every
word of its segment's region once from one entry of the pair and writes the
new word to the same region of the other entry. Each active segment has a
chain of its own, and the global mode has one chain over the whole line.

A slot writes entry F = (BLOCK_LINES x SLOTS - 1) mod 2 of the pair when its
segment has an odd number of slots left in the block, counting this one,
and the other entry when the number is even. Every segment's last slot of
the block therefore writes entry F, and in the global mode the slots of a
block write entries 0, 1, 0, ... in turn. The first slot of each segment in
the first line of a block reads nothing and adds to zero. The scatter keeps
the block's count of included pixels per segment, and the segments that the
global mode leaves idle count zero.

The ring has WINDOW_BLOCKS + 2 entries of RING_WORDS words of four 48-bit
values. At cycle 0 of the first line of block k, every entry that holds a
block older than k - WINDOW_BLOCKS is freed and two free entries become the
accumulating pair. At the end of the last scatter slot of the block's last
line, the entry written last becomes complete and its partner is freed.
Between these two points the ring can hold WINDOW_BLOCKS + 1 complete
entries. When the accumulating block is dead, both entries of its pair are
freed at its end. A read error counts against the pair only when the read
was issued while its entry belonged to the pair. A walker or diagnostic read
issued in the last cycles of an entry's old block returns after the block
start that reuses the entry, with a word that the new block overwrites
before it reads it, so the new block stays alive. Block numbers are 16 bits wide and ages are taken modulo
2\ :sup:`16`, so the numbering can wrap. A ring word holds value v in bits
48v + 47 to 48v. The sum of x_i x_j for packed entry e = i(i+1)/2 + j is in
word floor(e / 4), value e mod 4, and the sum of band i is in word
W_WORDS + floor(i / 4), value i mod 4. The count, block number, state (free,
accumulating, complete or dead) and epoch of every entry are held in
triplicated registers. The window is never kept as a running sum.

5.6 Coefficient banks
---------------------

Each of the two banks has a W RAM (W_WORDS words of four 24-bit mantissas)
and a mu RAM (D words of 32 bits), and an exponent, a window mask, a source
(on-board or host), a valid flag, a pending flag and a stale flag in
triplicated registers. The active bank is read only by the score engine and the feed.
The banks swap at cycle 0 of the first line of a block when the inactive bank
is pending, and the swap clears the flag. The stale flag is kept apart from
the valid flag, so a bank that turns invalid keeps its stale flag, and the
records carry the active bank's flag whether or not that bank is valid
(section 10.10).

In a build with TARGETS > 0 the mu RAM of each bank also holds the matched
filter of that bank. It has D + TARGETS words of max(32 + 24 x TARGETS, 64)
data bits, laid out as in the table below. Bits above the fields are zero.

=========== ================================ ========================================
Word        Bits                             Content
=========== ================================ ========================================
b < D       31:0                             mu_b
b < D       32 + 24k + 23 to 32 + 24k        vm_kb, coefficient of target k, signed
D + k       63:0                             c_k, constant of target k, signed
=========== ================================ ========================================

A band's mean and coefficients form one SECDED codeword and are always
written together. The feed reads word b of the active bank once per band and
receives mu_b with every vm_kb. The constants are read on the same port, one
word per cycle, in cycles that the feed leaves free, and a band read and a
constant read never share a cycle. An uncorrectable word found by either
kind of read, or by the walker, invalidates the bank as a bad mu word does
(section 7).

Beside the exponent, each bank keeps its target mask (TARGETS bits), the
exponent ev_k of every target and the signature generation that it was
formed from, in triplicated registers that swap with the bank. They are
delivered with the W exponent, for the segment of the W reads, and the mask
reads as 0 while the active bank is invalid. The first write of a run or of
a host upload to a bank clears its mask. Step 5 of a run writes each mu word
once with mu_b and every coefficient, then the TARGETS constant words, and
hands over the mask, the exponents and the generation with its end, on the
ports listed below. A host bank carries generation 0.

==================== ==== ====================== ===================================================
Port                 Dir  Width                  Function
==================== ==== ====================== ===================================================
i_fact_mu_wr         in   1                      mu word of band i_fact_mu_addr, as before
i_fact_vm_data       in   24 x TARGETS           coefficients written with that mu word, target k at 24k
i_fact_const_wr      in   1                      constant word write, never with a mu word write
i_fact_const_target  in   3                      target k of the constant
i_fact_const_data    in   64                     c_k
i_fact_mask          in   TARGETS                target mask, taken with i_fact_done
i_fact_ev            in   8 x TARGETS            exponents ev_k, taken with i_fact_done
i_fact_gen           in   8                      signature generation, taken with i_fact_done
i_const_rd           in   1                      constant read for the feed slot's segment
i_const_target       in   3                      target k of the constant read
o_vm_rdata           out  24 x TARGETS           coefficients of a band read, with o_mu_rdata
o_const_ok           out  1                      constant read valid, two cycles after i_const_rd
o_const_rdata        out  64                     c_k
o_target_mask        out  TARGETS                mask of the active bank, with o_w_exp
o_ev                 out  8 x TARGETS            exponents of the active bank, with o_w_exp
o_gen                out  8                      generation of the active bank, with o_w_exp
==================== ==== ====================== ===================================================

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

The table lists the SRAMs of the default build, with its 4 segments
(section 11.2). Every memory has a Hsiao SECDED code and a read latency of
two cycles.

================ ===== ================== ========== ============ =======
Memory           Count Words x data bits  Code bits  Write-back   Swept
================ ===== ================== ========== ============ =======
Row accumulator  4     128 x 69           8          no           no
Transposer bank  2     16,384 x 76        8          yes          no
Ring entry       10    2,144 x 192        9          complete     complete
W bank           8     520 x 96           8          yes          valid
mu bank          8     64 x 32            7          yes          valid
Work RAM         1     4,224 x 32         7          yes          no
Event FIFO       1     256 x 2 x 128      2 x 9      no           no
Band map table   2     64 x 10            5          yes          yes
Mask table       2     32 x 32            7          yes          yes
================ ===== ================== ========== ============ =======

In a build with TARGETS > 0 every mu bank RAM has D + TARGETS words of
max(32 + 24 x TARGETS, 64) data bits (68 x 128 with 9 code bits at TARGETS =
4), and a write-back restores the whole word with every field.

After a single-bit error the wrapper holds the corrected word and address
and writes them back in the next cycle that its owner leaves free. An owner
write to the held address cancels the write-back, so stale data never
replaces newer data. A correction that finds the holding register full is
counted as not written back. Swept memories are read word by word in free
cycles by a walker of their own.

6.1 Walker sweep
----------------

A walker reads the next word of its memory in every cycle that it owns,
while the sweep of the memory is enabled. It advances only when it reads and
wraps after the last word, so a full sweep is one walker read of every word.
A held write-back takes a free cycle ahead of the walker, and the walker
also waits while a correction is on its way into the holding register, so
that its own findings are not lost.

The table below gives the cycles that each walker owns and the full-sweep
period, the longest time between two walker reads of one word. The periods
hold while lines arrive back to back at LINE_MIN without host access to the
memory. MW = ceil(PIXELS / 32) is the number of mask words, and L is the
highest active segment (0 in the global mode, section 11.2).

============== ============== ================================= =================================== =======
Memory         Swept while    Walker cycles                     Full-sweep period (cycles)          Default
============== ============== ================================= =================================== =======
Ring entry     complete       the cycles without a window read  (L + 2) x RING_WORDS + D            1,136
W bank         valid          the cycles without a W read       ceil(W_WORDS / (SC - W_WORDS)) x SC 13,008
mu bank        valid          the cycles without a band or      ceil((D + TARGETS) /                542
                              constant read                     (SC - D - TARGETS)) x SC
Band map table reset sweep    the idle cycles of the copy       2 x D + 2                           130
               done
Mask table     reset sweep    the idle cycles of the copy       2 x MW + 2                          66
               done
============== ============== ================================= =================================== =======

The transform reads the active W bank in W_WORDS consecutive cycles of
every slot from 1 to SLOTS, and the feed reads the active mu bank in D cycles
of every slot from 0 to SLOTS - 1. Any SC consecutive cycles therefore leave
at least SC - W_WORDS cycles (the norm and the slack of the score lane) to
the W walker and SC - D cycles to the mu walker, and the cycles outside these
slots belong to the walker entirely. The constant reads of a build with
TARGETS > 0 take TARGETS more cycles of each slot, and the walker then
sweeps D + TARGETS words. The mu bank period is the same 542 cycles at the
default build with TARGETS = 0 and with TARGETS = 4. The W bank has the longest
period because the transform takes most of each slot. An inactive bank is
never read by an owner, and step 5 of a run writes each of its words once,
so its walker needs at most 2 x W_WORDS or 2 x (D + TARGETS) cycles, which
is within the period of the active bank.

A table copy is idle in every cycle without an ingest read, a host access, a
commit check or a background copy. During a line the ingest reads the band
map twice at the first beat and then at most once per bin, and the mask once
at the first beat and then at most once every eight beats, so at least half
of any window of the period is idle.

The scatter accumulator uses only the accumulating pair, so a complete entry
is read only by the window read-out of a run and by the diagnostic window.
Steps 1 and 2 of a run read every live entry in at most RING_WORDS + D
cycles, and runs start a block apart, so the reads of at most one run fall
within a period. Runs also start in host-loaded mode. The restart of steps 1
and 2 after a ring error adds up to RING_WORDS + D cycles once more.

6.2 Row accumulator and transposer words
----------------------------------------

Word j of a band holds pixels 4j to 4j + 3, and n runs from 0 to 3 in the
tables below. Band b of a line is held in transposer words b x PIXELS/4 to
b x PIXELS/4 + PIXELS/4 - 1 of its bank, in pixel order. A stored word holds
the data in its low bits and the check bits of the Hsiao code above them.

The row accumulator word gives each pixel a lane of 17 bits, laid out as
follows.

============== ============================================================
Bits           Field
============== ============================================================
17n + 15:17n   partial sum of pixel 4j + n
17n + 16       saturated, pixel 4j + n
68             uncorrectable read in an earlier band of the bin
76:69          check bits
============== ============================================================

The transposer word is laid out as follows.

============== ============================================================
Bits           Field
============== ============================================================
16n + 15:16n   binned sample of pixel 4j + n
64 + n         saturated, pixel 4j + n
68 + n         uncorrectable row accumulator read, pixel 4j + n
72 + n         masked, pixel 4j + n
83:76          check bits
============== ============================================================

A word read with an uncorrectable error is used as read, without
correction. Its partial sums or samples, saturated bits and masked bits are
passed on as they were read, like those of a word without error, whichever
stored bits were flipped, and the read marks all four pixels uncorrectable.
Those pixels carry the uncorrectable bit in their records and are left out of
the statistics, and the flag of each one follows FLAG_THRESHOLD and its masked
bit as read (section 4.3).

7 Errors
========

Each event has one defined action. A single-bit error in any memory is
corrected on the read and changes no output bit and no cycle. The actions for
the other events are listed below.

================================================ ==============================================================
Event                                            Action
================================================ ==============================================================
Uncorrectable row accumulator or transposer word used as read, its pixels marked uncorrectable and excluded
Uncorrectable W or mu word in the active bank    bank invalid for the rest of the block, pixels scored without statistics
Uncorrectable W or mu word in the inactive bank  bank invalid and not pending, so it is not swapped in
Uncorrectable word in a complete ring entry      entry dead, dropped from every window with its count
Uncorrectable word in the accumulating entry     the block is dead
Uncorrectable ring word read by a run            entry dead, the run restarts its collect step once (section 10.10)
Uncorrectable work RAM word                      run aborted, active bank kept and marked stale
Pivot at or below zero, L or W out of range      run stopped, active bank kept and marked stale
Window pixel count below MIN_COUNT               statistics restart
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
enabled. One event is one log entry and one count in the uncorrectable
counter of the memory kind.

A bad W or mu word of the active bank that a read issued in schedule cycle R
finds turns the bank invalid from cycle R on. A pixel slot keeps its
statistics only when every W and mu read that it uses (section 3.1) is
issued before cycle R. The slot whose read finds the word and every later
slot of the line are therefore scored without statistics. A mu word found
in slot q also takes the statistics of pixel slot q - 1, whose transform
still reads W in that slot, when b x WPB < W_WORDS for the band b of the
word. The following lines of the block read an invalid bank.

A swept memory (one ring entry, the W RAM or mu RAM of one bank, or one copy
of the band-map or mask table) reports each bad word once. It holds the
addresses of the uncorrectable words that it reported, up to four
(HELD_WORDS of the RAM wrapper), and compares them in parallel. When a read
issued in cycle R finds an uncorrectable word at address A and reports it,
the memory holds A. Reads of A issued after cycle R then report no
uncorrectable word, whichever reader issues them (the owner, the walker or
the ring diagnostic window), until the owner writes address A. Reads of A
issued after that write report again, so a word that is rewritten and goes
bad again is reported once more. Other bad words of the memory are reported
and held in the same way while A is held, and each held address is released
by its own rewrite, in any order. An owner write of A issued in cycle R + 1
has already replaced the word, so A is not held.

A bad word that is reported while all four entries are in use is not held,
and each read of it is reported and counted until a rewrite frees an entry.
The held addresses are kept rather than replaced, because a sweep over more
bad words than entries would otherwise report every one of them on each
pass.

Owner writes are the scatter accumulator's writes to a ring entry, a run's
step 5 or a host upload for a bank, and host writes, the commit and the
background copy for a table copy. The walker keeps its schedule, and the
owner actions of the table above follow every uncorrectable read, reported
or not (an entry dies, a bank turns invalid, a line is dropped and counted
in LINES_TABLE). Single-bit corrections are always reported, and the other
memories report every uncorrectable read.

A flop upset is invisible to SECDED. The control registers whose upset
could send a write to another word, drop one or repeat one are therefore
triplicated and voted where they are used, in the units listed below.

===================== ==================================================================
Unit                  Triplicated registers
===================== ==================================================================
Band map and mask     state, reset sweep address, copy selects, write enables and write
                      data selects, port registers, and the registers of the background
                      copy, the host access and the owner read
Statistics ring       entry table, accumulating pair, epoch, early window test, scatter
                      read entry, live set of a run
Scatter accumulator   block position of the line, segment fields of the next slot
                      (segment, first slot and parity flags), word counter (run flag,
                      segment, word and entry addresses, triangle position, entry
                      select, fresh and block end flags), the read-modify-write control
                      of every word with its segment, block end report, block count
                      of every segment
Row accumulator       valid flag, bin end flag, bank, RAM select and address of a beat,
                      with its transposer bank and address, from the read to the write
Transposer            bank requests, write enables and addresses
Coefficient banks     write enables, write addresses, accepted host write and its index
Factorization engine  run state and step, segment and mode of the run, form sequencer,
                      column walk of the Cholesky step, window count n with 3n,
                      low-count flag, copy of MIN_COUNT
Record FIFO           staging flag, write and read pointers, word count, full and empty
                      flags, read stages, output queue pointers, count, valid flag and
                      error flags
Every SECDED RAM      read flags and read address, flag and address of the held
                      correction, row and read selects of a macro tiling
Memory ring           record valid flag, sizing state and wait flag, sampled RING_SIZE,
                      the three sizing stages, burst length and wrap flag, issue
                      pointer, HEAD, unassigned record count, AW, W and B indices, beat
                      and good beat counts, length, end pointer and good beats of each
                      burst in flight, error flag, written and dropped counts
Register file         configuration registers, CMD pulse register, reset release flag,
                      write and read channel states, address taken on each channel,
                      write data and strobes, valid flags of the address and data taken,
                      busy, request and done flags of a unit access, its unit select,
                      timeout count, write flag, offset and write data
===================== ==================================================================

In the RAM wrapper these registers decide whether a correction is written
back and where, and the selects decide which word reaches the decoder, so
one upset there can neither store a valid codeword at a wrong address nor
an older word over a newer one. A macro tiling has one set of selects for
every 16 bits of its output word, so that each vote drives a small net.

In the register file the channel states decide when a request is taken and
when it is answered, and the valid flags decide when a write starts. The
address, data and strobes taken decide which register or unit word a write
reaches and what it holds. One upset there could answer a request that was
not made, join a write's data to the previous write's address, repeat the
previous write (a CMD write included) or send a unit access to another unit
or offset. The write data is triplicated with the address, because the bits
of a CMD or CTRL write act as commands. The flags, unit select and timeout
count of a unit access decide when the access ends and whose acknowledge it
takes, so they are triplicated as well.

The wrapper's other registers and the response registers of the register
file stay plain. The table lists the effect of one upset in each of them.

============================== ============================================================
Register                       Effect of one upset
============================== ============================================================
Held codeword                  the write-back stores the word with one bad bit, which the
                               next read corrects
Read data                      the owner gets one word with one bad bit and no error
Read valid                     the owner misses one read result or gets one extra
Uncorrectable flag of a read   one read is flagged uncorrectable in error, or one
                               uncorrectable read is not
Event register                 one event is added, dropped or changed, so one count or log
                               entry is wrong
Walker uncorrectable pulse     the owner acts once on a bad word that is not there (an entry
                               dies, a bank turns invalid), or misses one until the next
                               sweep
Walker address                 the sweep jumps once, so some words wait one more period,
                               and a correction still goes back to the word that was read
Held bad-word table            one bad word is reported once more, or one address is kept
                               quiet until the owner rewrites it
Last read word of a tiling     none, because the wrapper reads the RAM output only after a
                               read
Register read data             the host reads one word with wrong bits, from a register or
                               a unit window
Register response code         one access is answered with a wrong code (OKAY in place of
                               SLVERR, for example), and the access itself is unchanged
============================== ============================================================

The commit check, the host read tags and the status flags of a table and
the ring's diagnostic window stay plain. An upset there can refuse a valid
band map, which the host sees in BANDMAP_REFUSED, pass an invalid map that
the host wrote, or change one host response. The window sums of the ring,
the scatter's lane registers, lane entry indices, lane sums and read data, and
the row accumulator's samples and first-band flag stay plain like the rest
of the datapath, so an upset there changes the result of one run, one
block's statistics or one pixel's sum. The record FIFO's staged and queued
records stay plain as well, so an upset there changes bits of one record
but never its place in the stream. The event writer's record data register
and its pulse for a record voided by an uncorrectable FIFO word stay plain,
so an upset there changes bits of one record or one count of dropped
records. Each sizing pass recomputes the writer's stage registers from the
issue pointer and the ring registers, but an upset in the cycle before a
stage is used would still act once, as a wrong burst length, address or
wrap, so the stages are triplicated as well.

The record FIFO takes each word read from its RAM in the cycle given by its
own triplicated read stages, not by the RAM wrapper's read valid flag. An
upset of the wrapper's uncorrectable flag of a FIFO read voids one good
record, which is then counted as dropped, and an upset of its read data
register changes bits of one record.

One write path still has plain steering registers. The factorization
engine's RAM requests and the address tags that lead to them can write a
wrong work RAM word, so a run can end with a wrong W. The bank write flags
and addresses of the output step are plain as well. The engine passes the
flags to the bank in step 5 alone, so an upset there can change one W or mu
word of the result being written, but it never opens an inactive half
between runs.

The factorization engine's window count, low-count flag and copy of
MIN_COUNT are triplicated, because one upset there during a run could end
the run with a false low count. That would restart the statistics (the
run's segment alone in the segmented mode), and the swath or segment would
be scored without statistics until its window refilled. The count's triple,
which the mean divider takes, is held in the same triplicated word as the
count. The scatter's block counts are triplicated for a like reason, since
an upset of one would make that block's count disagree with its sums in
every run that reads it.

The read data and response codes of the register file are loaded for every
response before it is given. An upset there therefore changes one response,
and never takes, drops or repeats a transfer or a register write.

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
while HOST_MODE is clear. Clearing HOST_MODE closes an open upload and leaves
the inactive bank invalid and not pending, and CMD.UPLOAD_DONE is ignored
unless HOST_MODE is set and an upload is open. An upload that ends in the
cycle of a swap or up to 3 cycles before it is swapped in at the next block.
The host-loaded bit of the records follows section 3.1. A host bank that
turns invalid after an uncorrectable word gives records with the
no-statistics bit and without the host-loaded bit from the pixel slot that
loses its statistics on.

In a build with TARGETS > 0 an upload also carries the coefficients, the
constants, the exponents ev_k and the target mask of the bank, in windows
and in a write order that the Inowroclaw-RXD Interface Specification,
section 4.7, gives. The first write of an upload clears the bank's target
mask. In the free cycles that follow it, the bank writes zero to every
constant word that the host has not yet written, because the walker would
otherwise find the old contents of these words and invalidate the bank. An
upload that writes only W, mu and the W exponent therefore stores whole mu
words with zero coefficients and zero constants, and leaves no target valid.

9 Reset and Reconfiguration
===========================

Reset clears all control state, empties the ring, invalidates both banks,
restarts line numbering, and runs the table sweep before the sensor port
becomes ready. A statistics restart from CMD.STATS_RESTART, or a band-map
commit that takes effect, marks the next accepted line that meets the
command's lead (Inowroclaw-RXD Interface Specification, section 6) as the
first under a new configuration. At cycle 0 of that line the ring is
emptied, on-board banks are invalidated, block numbering restarts with that
line, and the epoch moves on, so a block from the old configuration is
discarded rather than completed. Host banks are kept. An on-board result
that waits for its swap is dropped before the swap of that line is decided,
so a pending host bank is swapped in as usual and an on-board one never is.
A line already in its schedule completes under its own configuration.
Thresholds and SAT_LEVEL take effect without a restart at the first beat
that meets their lead, and so does the mask, after its commit lead.

10 Factorization Engine
=======================

10.1 Runs
---------

The factorization engine turns the window of the statistics ring into W and
mu for the inactive coefficient bank. The sequencer counts blocks from reset or
the last statistics restart, with a fill count that stops at WINDOW_BLOCKS
(section 11.3), and starts the runs. A run starts at cycle 0 of the first
line of block k when k >= WINDOW_BLOCKS, in the cycle of the bank swap, and
reads the window of
blocks k - WINDOW_BLOCKS to k - 1. Its result is swapped in at the first line
of block k + 1, so block k is scored with W from blocks k - WINDOW_BLOCKS - 1
to k - 2. LOAD_SHIFT and MIN_COUNT are sampled when a run starts.

A run is a fixed sequence of steps, and the length of every step depends on
the build parameters only. The steps are listed below.

==== ========== ================================================================
Step Name       Work
==== ========== ================================================================
1    Collect    window count n, band sums s and the diagonal of the triangle
2    Form       every entry of A = n S - s s\ :sup:`T`, scaled and loaded, to the work RAM, and mu
3    Cholesky   the loaded matrix factored in place by columns
4    Inversion  W = L\ :sup:`-1`, row by row
F    Filter     matched filter of every target slot (TARGETS > 0 only, section 10.9),
                with the stop rule of step 5 from its first cycle and the discard
                check of step 4 moved to its last cycle (section 10.10)
5    Output     W scaled and normalized, written with mu to the inactive bank
==== ========== ================================================================

Steps 1 and 2 run once more from step 1 after the first ring error of a run
(section 10.10). The run start is cycle 0, and with P, C, I, M and O the
lengths of a pass of steps 1 and 2, of steps 3 and 4, of the filter step and
of step 5, the steps start at the cycles below. A repeated pass starts at
cycle 3 + P and moves every later cycle by P + 1. A build with TARGETS 0 has
no filter step.

============ ======================= ===========================
Event        Cycle, TARGETS 0        Cycle, TARGETS > 0
============ ======================= ===========================
Step 1       2                       2
Step 3       3 + P                   3 + P
Step 4       4 + P + C               4 + P + C
Filter       none                    5 + P + C + I
Step 5       5 + P + C + I           6 + P + C + I + M
Run end      6 + P + C + I + O       7 + P + C + I + M + O
============ ======================= ===========================

In the run end cycle the inactive bank is marked valid and pending. The
lengths depend on D and TARGETS alone and are computed by the package. M is
TARGETS x S and step 5 is TARGETS x (D + 2) cycles longer than with TARGETS 0
(section 10.9). The values for the tested triangles at TARGETS 0 are given
below.

==== ====== ======= ======= ====== =========
D    P      C       I       O      Run end
==== ====== ======= ======= ====== =========
8    170    654     377     49     1,256
12   298    1,188   714     95     2,301
36   2,140  11,336  9,495   707    23,684
64   6,473  51,810  48,359  2,149  108,797
==== ====== ======= ======= ====== =========

A run, including a repeated pass, ends before FACTOR_CYCLES, and
FACTOR_CYCLES is at most LINE_MIN. Consecutive lines start their schedules at
least LINE_MIN cycles apart, so a run always ends before the next line
begins, and a statistics restart or a block start always finds the engine
idle. The engine still abandons a run when a restart line comes while it is
running.

10.2 Notation
-------------

All quantities below are integers. floor(v / 2\ :sup:`k`) is an arithmetic
shift right by k for k > 0 and an exact shift left by -k for k <= 0, written
v >> k. bitlen(0) = 0 and bitlen(v) = floor(log2 v) + 1 for v > 0. Entry (i, j)
of a triangle has i >= j, and i and j run from 0 to D - 1.

10.3 Collect and form
---------------------

The window values are the sums over the live entries of the window: the pixel
count n, the band sums s_i and the products S_ij. A live entry is complete,
of the current epoch and of a block in the run's window. The engine computes

    A_ij = n S_ij - s_i s_j

exactly in 72-bit signed arithmetic. A_ii >= 0 for every i.

The shared exponent e is even. With b = bitlen(max_i A_ii),
e = 2 floor((b - 29) / 2) when b > 0 and e = 0 when b = 0, so the largest
diagonal entry has 29 or 30 bits after scaling. Every entry is scaled to a
32-bit mantissa

    Am_ij = A_ij >> e

and the diagonal is loaded with

    load = (max_i Am_ii) >> LOAD_SHIFT,   Am_ii <- Am_ii + load.

Every loaded Am_ii is below 2\ :sup:`31`.

10.4 Mean
---------

The mean of band j is

    mu_j = floor(s_j x 2\ :sup:`16` / n)

in the 16.16 format, computed by a sequential divider during step 2.

10.5 Cholesky
-------------

The factor L is kept as Lq_ij, a 32-bit signed value with 15 fraction bits in
the scale of Am. Column j, in order j = 0 to D - 1, is computed as follows.

1. The pivot is P_j = Am_jj x 2\ :sup:`30` - sum over k < j of Lq_jk\ :sup:`2`,
   exact. If P_j <= 0 the run stops with a pivot failure.
2. With b = bitlen(P_j), the pivot shift is h_j = 2 floor((b - 31) / 2) and the
   pivot mantissa is Pn_j = P_j >> h_j, so 2\ :sup:`30` <= Pn_j < 2\ :sup:`32`.
   The column exponent is g_j = h_j / 2 + 1.
3. R_j is the reciprocal square root of Pn_j / 2\ :sup:`32` with 30 fraction
   bits (section 10.6).
4. For every i > j:
   N_ij = Am_ij x 2\ :sup:`30` - sum over k < j of Lq_ik x Lq_jk, exact,
   Nm_ij = N_ij >> (g_j + 11), and Lq_ij = (Nm_ij x R_j) >> 34.

The diagonal of L is never formed, because only its reciprocal, r_j =
R_j x 2\ :sup:`-30-g_j`, is used. An Lq_ij outside the 32-bit signed range
stops the run with a range failure. The check applies to the exact value of
(Nm_ij x R_j) >> 34, before anything is stored.

10.6 Reciprocal square root
---------------------------

The seed table has one entry for each index t from 64 to 255:

    SEED(t) = floor(sqrt(2\ :sup:`41` / (2t + 1)))

which is 1/sqrt((t + 1/2) / 256) with 16 fraction bits, rounded down. It is
the only generated table of the design, and its generator is kept with the
RTL. For the pivot mantissa Pn, the index is t = Pn >> 24 and the start value
is Y_0 = SEED(t) x 2\ :sup:`14`. Two Newton steps follow, each computing, from
Y_k:

    Q = (Y_k x Y_k) >> 30
    U = (Pn x Q) >> 32
    E = 3 x 2\ :sup:`30` - U
    Y_k+1 = (Y_k x E) >> 31

and R = Y_2. For every pivot mantissa, 2\ :sup:`30` <= R < 2\ :sup:`31`.

10.7 Inversion
--------------

W = L\ :sup:`-1` is kept as Wq_ij, a 32-bit signed value. Column j has its
own fraction F_j = g_j + 21, so an entry keeps the precision of its column's
pivot whatever the other columns hold. The diagonal is

    Wq_jj = R_j >> 9

so every diagonal entry is below 2\ :sup:`22`. An entry of W can exceed the
largest diagonal entry of its column by up to the square root of the condition
number, so the format leaves nine bits of headroom, enough for a loaded
condition number of 2.6e5. Rows are computed in order
i = 1 to D - 1, and within a row in order j = 0 to i - 1:

    Qv_ij = - sum over k = j to i - 1 of Lq_ik x Wq_kj, exact,
    Qm_ij = Qv_ij >> (g_i + 11), and Wq_ij = (Qm_ij x R_i) >> 34.

An entry outside the 32-bit signed range stops the run with a range failure,
which is handled as a pivot failure and counted in RANGE_FAILS as well. As for
Lq, the check applies to the exact value of (Qm_ij x R_i) >> 34.

10.8 Output
-----------

The bank holds one exponent, so every column is brought to the fraction
F = gmin + 21 of the column with the smallest g. The largest magnitude on that
scale is

    M = max over all entries of ceil(\|Wq_ij\| / 2\ :sup:`g_j - gmin`)

The ceiling keeps every mantissa within 24 bits. With V_ij = n x Wq_ij, the
output shift is sh = max(0, bitlen(n x M) - 23). The bank receives

    wm_ij = V_ij >> (sh + g_j - gmin),   ew = sh - e/2 - F

as 24-bit signed mantissas and the bank exponent, and mu_j. In a build with
TARGETS > 0, mu word b of the bank holds mu_b in bits 31:0 and vm_kb of every
target k in bits 32 + 24k + 23 to 32 + 24k, zero above, and word D + k holds
c_k in bits 63:0, zero above. The target mask and ev_k of the filter step go
to the half with the signature generation of the run. The bank's window
field is the window mask of the pass that produced the result, in which bit
WINDOW_BLOCKS - a is set when the block a blocks before block k was live at
the start of that pass (a = 1 to WINDOW_BLOCKS).
The pending flag is set when the last word is written.

10.9 Filter step
----------------

In a build with TARGETS > 0 the filter step runs between steps 4 and 5 of
every run. For every target slot k = 0 to TARGETS - 1 it forms the matched
filter of the run's own window

    v_k = C\ :sup:`-1` a_k / (a_k\ :sup:`T` C\ :sup:`-1` a_k),   a_k = t_k - mu

where C is the loaded covariance factored in step 3 and t_k is signature k of
the active signature table. The result is held as 24-bit signed mantissas
vm_kb with one exponent ev_k and the constant c_k, so that a score lane
computes

    f_k = (2\ :sup:`16` sum over b of vm_kb x x_b - c_k) x 2\ :sup:`ev_k - 32` = v_k\ :sup:`T` (x - mu)

with the real coefficient vm_kb x 2\ :sup:`ev_k - 16` per unit of x. Every
slot runs the same schedule whether or not bit k of TARGET_EN is set, so the
step length depends on D and TARGETS alone. TARGET_EN and the generation of
the active signature table are sampled when the run starts, with LOAD_SHIFT
and MIN_COUNT.

C\ :sup:`-1` a is found as a float64 solver finds it, by the forward
substitution u = L\ :sup:`-1` a and the back substitution
x = L\ :sup:`-T` u, both with the Lq, g_j and R_j of step 3 and the
arithmetic of section 10.5, step 4, under a scale that follows the values.
The step takes neither Wq nor the output mantissas, because the back
substitution on Lq needs no column fraction F_j, and it came out up to 2 bits
closer to float64 than W\ :sup:`T` u on the columns of Wq in the accuracy
test.

Steps of a slot
~~~~~~~~~~~~~~~

The notation of section 10.2 applies. Both substitutions run on the same
rule, in which the scale follows the values so that every result keeps 30
bits whatever the direction of a against the eigenvectors of C. For the
leading terms H_j, the bands are taken in order (j = 0 to D - 1 forward,
j = D - 1 down to 0 back), with E_j the entries of Lq on the other side of
band j (Lq_jk for k < j forward, Lq_ij for i > j back), band p the band
before band j in that order and z_j the scale shift after band j, 0 before
the first band. With z the shift after the band before p, band j computes

    N_j = ((H_j >> z) - sum over older k of (y_k x E_jk) >> (z - z_k)) >> r_p - y_p x E_jp
    Nm_j = N_j >> (g_j + 11),   r_j = max(0, bitlen(\|Nm_j\|) - 33)
    y_j = ((Nm_j >> r_j) x R_j) >> 34,   z_j = z_p + r_j

where the older k are the bands before p, each product is exact and each
shift is applied to its own product. The result of band j is y_j at the shift
z_j, and the results are brought to the last shift Z by y_j >> (Z - z_j) when
they are read. A shift r_j > 0 lowers the scale of every later band by r_j
bits. The sum over the older bands needs only shifts known before band p
ends, and r_p is applied once to that partial sum, so a column's products
can be issued while the previous column is still in its pipeline. The
shifts z_j of a substitution are kept in a 7-bit register per band.

A slot computes:

1. The difference a_b = t_b - mu_b for every band, exact as 33-bit signed
   values in the 16.16 format, and A1 = sum over b of \|a_b\|, below
   2\ :sup:`38`.
2. The forward substitution with H_j = a_j >> (sa0 - 30),
   sa0 = bitlen(A1) - 32, so every \|H_j\| is below 2\ :sup:`62`. Its
   results, at its last shift Zu, are uq_j, and sa = sa0 + Zu. This is the
   Cholesky row i = D of section 10.5, step 4, with a >> sa in place of
   Am_Dj and a moving scale.
3. The norm Q = sum over j of uq_j\ :sup:`2`, exact. When Q < 2\ :sup:`30`
   the target has the small outcome, and the reciprocal is not formed (Y = 0
   and hq = 0). Otherwise the norm shift is hq = 2 floor((bitlen(Q) - 31) / 2),
   which is at least 0, Rq is the reciprocal square root of section 10.6 of
   the mantissa Q >> hq, and

       Y = (Rq x Rq) >> 30,   2\ :sup:`30` <= Y < 2\ :sup:`32`

   so that 1/Q is Y x 2\ :sup:`-62-hq` to within 2\ :sup:`-27` of its value.
4. The back substitution with H_j = uq_j << sx0, sx0 = 62 - bitlen(U1) and
   U1 = sum over j of \|uq_j\|, below 2\ :sup:`36`. Its results, at its last
   shift Zx, are xq_j, and sx = sx0 - Zx - 15.
5. The packed value of every band, p_j = xq_j x Y, exact and below
   2\ :sup:`62`, with s_j = max(0, bitlen(\|p_j\|) - 23). The v word of band j
   holds p_j >> s_j (24-bit signed) in bits 23:0 and s_j in bits 31:24. The
   top shift is the largest s_j of a nonzero p_j, and 0 when every p_j is 0.
6. The coefficients and the exponent:

       vm_b = (p_b >> s_b) >> (top - s_b),   ev = top - 15 - sa - sx - hq

   and the constant c = sum over b of vm_b x mu_b, exact, with
   \|c\| < 2\ :sup:`61`.

The largest \|vm_b\| has exactly 23 bits, so the mantissas are normalized.
In the scale of Am, uq is (L\ :sup:`-1` a') x 2\ :sup:`15` for
a' = a x 2\ :sup:`-sa` and xq is (L\ :sup:`-T` u) x 2\ :sup:`15 + sx`. The
norm uses the reciprocal square root of section 10.6 unchanged, since Q >> hq
lies in its range of pivot mantissas, and no divider is needed.

Ranges and outcomes
~~~~~~~~~~~~~~~~~~~

Every Nm_j is below 2\ :sup:`33` after its shift, so it fits the 36-bit
multiplier operand, and every uq_j and xq_j is below 2\ :sup:`30`. N_j is
below 2\ :sup:`68` in the 72-bit accumulator, Q below 2\ :sup:`66`, and p_j
and c fit the accumulator as well. sa, sx, hq, s_j and top fit 8-bit signed
registers. The only check is therefore on ev, and an ev outside EV_MIN to
EV_MAX gives the range outcome. A signature of 16.16 values gives an ev of at
most 11 in the test windows, so EV_MAX is a safeguard.

Each slot ends in one of the outcomes below, of which the first that applies
is taken. The outcome of every slot is passed to step 5 with ev_k.

========================================= ====================================================
Condition                                 Outcome
========================================= ====================================================
Bit k of TARGET_EN clear                  not enabled, mask bit k clear
Uncorrectable word in a read of t_k       signature, mask bit k clear
Q < 2\ :sup:`30` (Q = 0 when t_k = mu)    small, mask bit k clear
ev outside EV_MIN to EV_MAX               range, mask bit k clear
None of the above                         good, mask bit k set
========================================= ====================================================

A slot that does not end good writes zero mantissas and a zero constant,
and its ev_k is 0. The target mask of the result is TARGET_EN less the slots
that did not end good, and neither the run nor its W and mu are affected by
a target outcome. An uncorrectable work RAM word aborts the run as in every
step (section 10.10).

Schedule
~~~~~~~~

Slot k occupies the cycles k x S to (k + 1) x S - 1 of the step, counted from
its first cycle, and the step is TARGETS x S cycles long. The phases of a
slot and their use of the work RAM port and the shared multiplier are listed
below, with the column loop

    F(D) = sum over m = 1 to D of max(m + 1, 2 FMUL_LAT + 10)

which is 20 D for D <= 19 and T + D + 171 above. Forward band j takes
max(j + 2, 20) cycles and back band j takes max(D - j + 1, 20), because
the product with the newest result, the sum, the shifts and the product with
R_j take 2 FMUL_LAT + 10 cycles from one band to the next.

============= ==================== ============================================= ============
Phase         Cycles               Work RAM port                                 Multiplier
============= ==================== ============================================= ============
Difference    D + 8                D reads of mu                                 none
Forward       F(D) + 20            T reads of Lq and R, D reads of mu            T
Norm          D + 53               none                                          D + 7
Back          F(D) + 20            T reads of Lq and R, D writes of v words      T + D
Coefficients  3D + 13              2D reads of v and mu, D + 2 writes of vm, c   D
Slot (S)      2F(D) + 5D + 114     2T + 6D + 2                                   2T + 3D + 7
============= ==================== ============================================= ============

The signature of band b is read in cycle b of the slot, and the budget
takes a signature read latency of at most 4 cycles. The row cache entry b
holds t_b from the difference phase, uq_b from forward band b and xq_b from
back band b, so the products of a substitution read one work RAM word and
one cache word in a cycle. The norm phase holds the seven products of the
reciprocal, which are dependent (three for each Newton step and Rq x Rq).

Step 5 reads the D vm words and two constant words of every target besides
W and mu, so it is TARGETS x (D + 2) cycles longer. Each target therefore
adds

    Phi(D) = S + D + 2 = 2F(D) + 6D + 116

cycles to a run, 2T + 8D + 458 for D >= 19. The factorization budget becomes

    FACTOR_CYCLES(D, TARGETS) = floor(D\ :sup:`3` / 3) + 16 x T + 4096 + TARGETS x Phi(D)

and LINE_MIN = max(SCHED_CYCLES, FACTOR_CYCLES) and RUNS_PER_LINE =
floor(LINE_MIN / FACTOR_CYCLES) keep their formulas. TARGETS 0 gives the
values of release 1.1, and the one more step boundary of a run is covered by
the existing margin. The table gives the slot length and FACTOR_CYCLES.

==== ====== ====== ========== ========== ========== ==========
D    S      Phi    TARGETS 0  TARGETS 1  TARGETS 4  TARGETS 8
==== ====== ====== ========== ========== ========== ==========
8    474    484    4,842      5,326      6,778      8,714
12   654    668    5,920      6,588      8,592      11,264
36   2,040  2,078  30,304     32,382     38,616     46,928
64   5,064  5,130  124,757    129,887    145,277    165,797
==== ====== ====== ========== ========== ========== ==========

LINE_MIN of the tested builds, and of the default build with D = 36, is
given below. RUNS_PER_LINE is 1 in every one of them.

=================== ========== ========== ========== ========== ==========
Build               SCHED      TARGETS 0  TARGETS 1  TARGETS 4  TARGETS 8
=================== ========== ========== ========== ========== ==========
default (D = 64)    140,401    140,401    140,401    145,277    165,797
max (D = 64)        140,405    140,405    140,405    145,277    165,797
default, D = 36     47,161     47,161     47,161     47,161     47,161
small (D = 8)       148        4,842      5,326      6,778      8,714
odd (D = 12)        357        5,920      6,588      8,592      11,264
min (D = 8)         361        4,842      5,326      6,778      8,714
=================== ========== ========== ========== ========== ==========

At D = 64, LINE_MIN stays under the 150,000-cycle limit of section 3.3 up
to TARGETS 4 (145,277) and passes it from TARGETS 5 on (150,407), though it
stays under the line period of 177,667 cycles up to TARGETS 8.

Accuracy
~~~~~~~~

Against a float64 matched filter of the same loaded covariance (Cholesky
and triangular solves), with the mean s/n, f_k is within
2\ :sup:`-10` x max(1, \|f_k\|) for loaded condition numbers up to 1e5 at
D = 8, 12 and 64. The test scores background pixels of the window, the
signatures, pixels between them and uniform random pixels, for targets at
random and along the weakest and strongest eigenvectors of C. A fixed scale
taken from a bound on W would leave a target along a strong eigenvector with
about 19 bits of uq at a condition number of 1e5, and errors up to
2\ :sup:`-4.5` x max(1, \|f_k\|) at pixels far along a weak direction. The
moving scale of the substitutions keeps 30 bits for every target.

10.10 Failures and modes
------------------------

A run ends in one of the outcomes below. Every outcome is counted, and the
last one is held in FACT_STATUS (Inowroclaw-RXD Interface Specification,
section 4.6).

================================================ =====================================================================
Event                                            Outcome
================================================ =====================================================================
Normal end                                       inactive bank valid and pending, swapped in at the next block, FACT_RUNS counts
Window count n < MIN_COUNT or n = 0 after step 1 statistics restart from the next accepted line, LOW_COUNT status and interrupt, LOW_COUNTS counts
Pivot P_j <= 0                                   run stopped, PIVOT_FAILS counts, PIVOT interrupt
Lq or Wq entry out of range                      run stopped, PIVOT_FAILS and RANGE_FAILS count, PIVOT interrupt
Ring error in the first pass of steps 1 and 2    entry dead (ring), steps 1 and 2 run once more with the remaining entries
Ring error in the repeated pass                  run aborted, FACT_ABORTS counts
Uncorrectable work RAM word                      run aborted, FACT_ABORTS counts
Statistics restart (first line of a new epoch)   run abandoned, nothing written, FACT_ABANDONS counts
HOST_MODE, upload or pending bank, end of step 4 TARGETS 0: run discarded without a bank write, FACT_DISCARDS counts, causes in FACT_STATUS
The same in the last cycle of the filter step    TARGETS > 0: run discarded without a bank write, FACT_DISCARDS counts, causes in FACT_STATUS
The same in an earlier cycle of the filter step  TARGETS > 0: stop rule of step 5, run ended at once, no bank write, FACT_STOPS counts
HOST_MODE or an open upload in a cycle of step 5 run ended at once, no further bank write, FACT_STOPS counts
Target slot not good (section 10.9)              target's mask bit clear, the run with its W and mu stands
HOST_MODE in the run end cycle                   run end ignored by the bank, which stays invalid, FACT_STOPS counts
================================================ =====================================================================

A restart line ends a run as abandoned whatever else happens in that cycle,
and an uncorrectable work RAM word ends it as aborted ahead of any event of
the running step.

A ring error is an uncorrectable word read by the engine, or a live entry
that dies during the pass through any reader (the walker or the diagnostic
window), because the window sums would then no longer agree with n. A pass
always runs to its end, however many ring errors it sees, and the low-count
check of a pass that has seen a ring error is left to the repeated pass.

A run that ends in a pivot failure, a range failure or an abort leaves the
inactive bank invalid, so the active bank stays in force. An inactive bank
that waits for its swap was not written by the run, so a host upload that
ended during the run is kept and swapped in as usual. When HOST_MODE is
clear in its last cycle, such a run also marks the active bank stale,
whether that bank came from a run or from the host and whether or not it is
valid. While HOST_MODE is set the host owns the banks, so neither a failed
run nor a run discarded or ended in step 5 changes a stale flag. A bank
written by a run or an upload is not stale. Nothing else sets or clears a
stale flag, and a bank that turns invalid after an uncorrectable word or a
statistics restart keeps its flag. The stale bit of a record and of a line
summary is the stale flag of the active bank in schedule cycle 1 of the line
(section 3.1), whether or not that bank is valid. A run starts at cycle 0 of
a line and ends before the next line begins, so a failed run marks the
records from the next line on, until the next swap.

A window whose every pixel is equal gives A = 0, a zero pivot in column 0 and a
pivot failure at every run. A singular covariance that is not zero is made
positive definite by the loading whenever load is at least D, since the scaling
changes each entry by less than one.

While HOST_MODE is set, runs still start, and their results are discarded
before step 5. When HOST_MODE is cleared, the host bank stays in force until
the result of a good run is swapped in. A run never writes a bank that waits
for its swap, and a host write never meets a run's write in one bank, because
host writes need HOST_MODE and a run ends its step 5 as soon as HOST_MODE is
set.

10.11 Work RAM
--------------

The work RAM is a single-port SRAM of 32-bit words with a Hsiao code of 7
check bits, 2T + D words in a build with TARGETS 0 and
2T + 2D + TARGETS x (D + 2) words otherwise. The words are laid out as below.

=============================================== ===========================================
Words                                           Contents
=============================================== ===========================================
0 to T - 1                                      Am in packed row-major order, overwritten in
                                                place by Lq, with R_j in the diagonal word
T to 2T - 1                                     Wq in the same order
2T to 2T + D - 1                                mu
2T + D to 2T + 2D - 1                           v words of the slot being filtered
2T + 2D + k (D + 2) to 2T + 2D + k (D + 2) + D  vm_kb of target k (b = 0 to D - 1), sign
- 1                                             extended, then c_k bits 31:0 and 63:32
=============================================== ===========================================

The filter step keeps t_b, uq_b and xq_b of a slot in entry b of the
engine's row cache, so a slot needs no other work RAM words.
Corrected words are written back in cycles that the engine leaves free, and
an engine write to the held address cancels the write-back.

11 Segmented Statistics
=======================

11.1 Segments and mode
----------------------

In the segmented mode the swath is split across track into SEGMENTS
segments of contiguous pixel slots. Each segment has its own block
statistics, window, factorization runs, W, mu and W exponent, and every
pixel is scored with the coefficients of its own segment. A background that
changes across the swath (view angle, illumination, land and sea in one
line) is then followed per segment instead of being smeared into one mean
and covariance.

CTRL.SEGMENTED selects the mode. While it is clear (the reset value) one
segment, segment 0, covers the whole swath, and the block behaves as
described in sections 1 to 10, with the same records, summaries, register
reads and cycles for every SEGMENTS. While it is set, all SEGMENTS segments
are active. The active segments are segment 0 alone in the global mode and
segments 0 to SEGMENTS - 1 in the segmented mode.

Segments are cut on slot boundaries, so the LANES pixels of one slot share a
segment. The first SLOTS mod SEGMENTS segments have ceil(SLOTS / SEGMENTS)
slots and the others floor(SLOTS / SEGMENTS), in order across the swath. The
sequencer counts segments with counters against these constant lengths. A
build must meet SEGMENTS <= SLOTS and SEGMENTS <= BLOCK_LINES x
RUNS_PER_LINE, which the top level checks at elaboration. The default build
has 4 segments of 64 slots, 256 pixels each.

A change of CTRL.SEGMENTED takes effect like a statistics restart (section
9), at the first accepted line whose first beat comes at least 2 cycles
after the register write. That line restarts every segment and, in
addition, invalidates every bank half except a host half whose upload ended
while CTRL.SEGMENTED already held the new value. A host can therefore set
the mode, upload coefficients and then start the stream, while halves
loaded under the other mode never return. A change that is written back
before a line sees it has no effect. A host half keeps the value that
CTRL.SEGMENTED held when its upload ended, even when that value was written
back before a line saw it, and a later change to that value keeps the half.

11.2 Memories
-------------

The table lists the memories that change with SEGMENTS. Every other memory
is unchanged.

============ ================================================= ==========================
Memory       Arrangement                                       Default build (SEGMENTS 4)
============ ================================================= ==========================
Ring entry   SEGMENTS regions of RING_WORDS words in one SRAM  10 x 2,144 x 192 bits
W bank       one W RAM per bank and segment                    8 x 520 x 96 bits
mu bank      one mu RAM per bank and segment                   8 x 64 x 32 bits
============ ================================================= ==========================

Region g of an entry starts at word g x RING_WORDS. The block number, epoch
and state stay per entry, while the pixel count and a dead flag are kept per
entry and segment in triplicated registers. An entry is dead when the
regions of every active segment are dead. In the global mode the count of
segment 0 is the entry count of section 5.5, and the other counts of an
entry taken in the global mode stay 0. An entry that has not been taken
since a change to the global mode keeps the counts and dead flags of its
other regions, which are never used, until it is taken again.

The valid, pending, stale, source, window mask, exponent and upload mode of
a bank half are kept per bank and segment, and each segment has its own
triplicated bank select. A swap, failure or upload of one segment therefore
never moves another segment's bank, and the score engine and the feed read
only the active RAMs of the slot's segment while the engine and the host
write only inactive ones. No W or mu RAM is read and written in one cycle.

The ring walker sweeps words 0 to (last + 1) x RING_WORDS - 1 of a complete
entry, where last is the highest active segment, so in the global mode it
reads region 0 alone and never meets a region that was not written since
power-up. Its full-sweep period is (last + 2) x RING_WORDS + D cycles, 1,136
in the global mode and 2,744 in the segmented mode at the default build. A
run of segment g reads only region g of the live entries, and runs start at
least FACTOR_CYCLES apart, so the reads of at most one run fall within a
period. The diagnostic window reaches every word of every region and
every per-segment count (Inowroclaw-RXD Interface Specification,
section 4.5).

11.3 Schedule
-------------

The score and scatter schedules of section 3.1 are unchanged. The W word
address, the mu address and the W exponent come from the segment of the
slot, and the exponent travels with the slot through the lanes.

The scatter accumulator keeps one chain per active segment through the
accumulating pair. The scatter of pixel slot q reads region seg(q) of one
entry of the pair and writes it to the other. The read entry is chosen by
the parity of the slots that the segment has left in the block, this one
included, so that the last slot of every segment writes the entry that
becomes complete, whatever the segment's length. The first slot of each
segment in the first line of a block reads nothing. A slot's writes end
within the slot, so the change of region at a segment boundary meets no
read and write of one entry in one cycle.

Each line has RUNS_PER_LINE run slots of FACTOR_CYCLES cycles, run slot r
starting at schedule cycle r x FACTOR_CYCLES. The run of segment g takes run
slot g mod RUNS_PER_LINE of line floor(g / RUNS_PER_LINE) of block k. It
starts when the segment is filled and the line is not a restart line, reads
region g of the live entries of blocks k - WINDOW_BLOCKS to k - 1 with their
segment counts, and writes segment g of the inactive bank. A run ends within
its run slot, so the engine runs one segment at a time and the last run of a
block ends before the next block begins. At cycle 0 of the first line of
block k + 1 every active segment whose inactive half is pending swaps on its
own. Block k is therefore scored in every segment with its own statistics
of blocks k - WINDOW_BLOCKS - 1 to k - 2, as in the global mode, which has
one run at cycle 0 of the first line of a block.

A segment is filled when WINDOW_BLOCKS complete blocks have been collected
since its last restart. Each segment has a fill count, set to 0 by a restart
line. At each later block start the count steps up to at most WINDOW_BLOCKS,
or is held at 0 when the block that just ended was hit by a restart of the
segment alone (section 11.4).

11.4 Errors and restarts
------------------------

Outcomes are per run and so per segment. A pivot failure, range failure or
abort in the run of segment g marks segment g's active half stale under the
rules of section 10.10, and the other segments swap as usual. A discard
checks segment g's pending flag. An uncorrectable word in region g of a
ring entry marks only segment g of that entry dead, with its count, whatever
reader finds it, and a run of segment g sees a ring error only in region g.
An uncorrectable word in segment g's W or mu RAM affects segment g alone:
from the read that finds it, the slots of segment g are scored without
statistics under the rule of section 7, and slots of other segments keep
theirs.

A window count below MIN_COUNT restarts the statistics in the global mode as
in section 10.10. In the segmented mode it restarts segment g alone at cycle
0 of the next scheduled line. Region g of every entry, the accumulating one
included, is marked dead, segment g's on-board halves are invalidated and
its fill count returns to 0, so its window refills from the next block and
its runs are held until then. Its pixels are scored without statistics, and
so never excluded by score, until a run of segment g succeeds again. Host
halves are kept. CMD.STATS_RESTART, a band-map commit and a change of
CTRL.SEGMENTED restart every segment.

11.5 Host upload
----------------

UPLOAD_SEG names the segment of an upload. It is taken at the first write
of an upload and held until CMD.UPLOAD_DONE, which marks that segment's
inactive half valid, pending and host-sourced and records the mode in
CTRL.SEGMENTED with it. A write that would change UPLOAD_SEG while an upload
is open, or set it to SEGMENTS or more, is refused with SLVERR. An upload to
a segment that the current mode does not use is kept, but it is not swapped
in while that mode lasts.

11.6 Records
------------

Pixel records keep their layout, since the pixel index gives the segment. A
pixel's stale, host and no-statistics bits are those of its own segment's
active half, taken in schedule cycle 1 as in section 3.1. The line
summary's no-statistics, stale and host bits are set when any pixel of the
line carries them. In the segmented mode the summary's window field is the
window mask of the active segment with the fewest blocks in its mask, the
lowest such segment on a tie, and a segment whose active half is invalid or
host-loaded counts as 0 blocks and gives a field of 0.

12 Matched-Filter Mode
======================

12.1 Function
-------------

The matched-filter mode looks for known materials. The host uploads up to
TARGETS target signatures t_k, spectra in detection-band units, and every
factorization run forms from its own window the matched filter of every
target slot k,

    v_k = W\ :sup:`T` W a_k / \|W a_k\|\ :sup:`2`,   a_k = t_k - mu,

which it writes with W and mu to the inactive half. Every pixel is scored
against every target as

    f_k = v_k\ :sup:`T` (x - mu),

which is 1 for a pixel of the pure signature, grows with the abundance of the
material in the pixel and is near 0 on the background. The RX score d is
computed in every mode as before. In the segmented mode a pixel's active half
is that of its own segment (section 11), so each segment forms its own
filters from its own window.

CTRL.DETECT selects the mode. It is sampled at the first beat of a line, as
are MF_THRESHOLD_k and MF_EXCL_THRESHOLD_k, like FLAG_THRESHOLD. The modes are
listed below.

===== ========== ==============================================================
Value Mode       Record of a pixel
===== ========== ==============================================================
0     RX         pixel record under section 4.3, reset value
1     MF         target record when the pixel passes a target
2     RX and MF  target record when the pixel passes a target, otherwise a
                 pixel record under section 4.3
3     reserved   must not be written
===== ========== ==============================================================

In modes 1 and 2 target k is valid for a pixel when its bit is set in the
target mask of the pixel's active half and the pixel is scored with
statistics. A pixel passes target k when k is valid, the pixel is not masked
and f_k >= MF_THRESHOLD_k. A pixel that passes any target gives one target
record, which names the passing target with the largest f_k (the lowest k on
a tie) and carries that f_k. A pixel never gives two records, so the record
cycles T_rec(p) and T_SUM of section 3.2 hold in every mode. The flagged count
of the line summary counts pixel records and target records together.

In modes 1 and 2 a pixel is also excluded from the statistics when
f_k >= MF_EXCL_THRESHOLD_k for any valid target k. The exclusion rules of
section 4.3 hold in every mode, and the excluded count of the summary counts
a pixel once.

12.2 Formats
------------

The quantities of the mode have the formats below. Every operation is exact
unless a rounding is stated.

=================================== ==========================================================
Quantity                            Format
=================================== ==========================================================
t_k, signature                      unsigned, 16 integer and 16 fraction bits (SIG_W = 32)
vm_kb, coefficient                  24-bit signed mantissa (VM_W), value vm_kb x 2\ :sup:`ev_k - 16`
ev_k, filter exponent               8-bit signed (EV_W), one per target and half, legal
                                    range EV_MIN = -48 to EV_MAX = 15
acc_k                               sum over b of vm_kb x x_b, 47-bit signed (MF_ACC_W)
c_k, constant                       sum over b of vm_kb x mu_b from the stored mantissas,
                                    64-bit two's complement (MF_CONST_W), \|c_k\| < 2\ :sup:`61`
F_k                                 2\ :sup:`16` x acc_k - c_k, 64-bit signed (MF_F_W)
f_k                                 F_k x 2\ :sup:`ev_k - 32`
MF_THRESHOLD_k, MF_EXCL_THRESHOLD_k 32-bit signed T (MF_THR_W), value T / 2\ :sup:`16`
f_k in a target record              IEEE-754 binary32, round to nearest even
Target mask                         TARGETS bits per half
Signature generation                8-bit unsigned count (MF_GEN_W), wraps
=================================== ==========================================================

F_k is the sum over b of vm_kb x z_b, with z_b of section 4.1, so
\|F_k\| < 2\ :sup:`61` for every x and mu, and f_k is the dot product of the
coefficient values with x - mu.

With TARGETS > 0 the mu RAM of a half holds the coefficients and constants
beside mu, in D + TARGETS words of max(32 + 24 x TARGETS, 64) data bits laid
out as below. Bits above the fields are zero. With TARGETS 0 the mu RAM is
that of section 5.6.

========= ============================ =================================
Word      Bits                         Field
========= ============================ =================================
b < D     31:0                         mu_b
b < D     32 + 24k + 23 : 32 + 24k     vm_kb, k = 0 to TARGETS - 1
D + k     63:0                         c_k
========= ============================ =================================

The target mask, the exponents ev_k and the signature generation of each half
are kept beside it in triplicated registers. A half written by a run holds
the generation of the signatures that the run read, and a host half holds the
generation in force when its upload ends.

The memories that the mode changes or adds are given below for TARGETS 4 at
the default build, with their check bits.

=============== ===== ================== ==========
Memory          Count Words x data bits  Code bits
=============== ===== ================== ==========
mu bank         8     68 x 128           9
Signature table 2     256 x 32           7
=============== ===== ================== ==========

The feed reads D + TARGETS words of the active mu RAM in every slot, so the
mu walker of section 6.1 keeps ceil((D + TARGETS) / (SC - D - TARGETS)) x SC
as its full-sweep period, 542 cycles at the default build.

12.3 Scores and decisions
-------------------------

Each score lane has TARGETS multipliers of its own. As the feed loads band b
of a pixel, the lane adds vm_kb x x_b to acc_k for every k, and at the end of
the load it forms F_k = 2\ :sup:`16` x acc_k - c_k. The constant c_k of pixel
slot q is read from mu word D + k at schedule cycle q x SC + D x WPB + k, and
for the rule of section 7 this read counts as a mu read of pixel slot q.

The threshold compare is exact. Because ev_k <= 15,

    f_k >= T / 2\ :sup:`16`   exactly when   F_k >= T x 2\ :sup:`16 - ev_k`,

with a left shift of T by 1 to 64 bits. The best target is the passing target
with the largest f_k, compared exactly across different exponents. For
F_k > 0 a larger bitlen(\|F_k\|) + ev_k gives a larger f_k, and at equal sums
the magnitudes left-aligned to 64 bits decide. Negative values are ordered in
reverse by the same two keys and lie below F_k = 0, which lies below every
positive value. Equal values leave the lowest k.

The f_k of a target record is the exact value F_k x 2\ :sup:`ev_k - 32`
rounded once to binary32, to nearest with ties to an even significand. The
24-bit significand is taken from \|F_k\| and the sign from F_k. Over the legal
range a nonzero \|f_k\| lies between 2\ :sup:`-80` and 2\ :sup:`46`, so the
result is always a normal number, and F_k = 0 gives +0.0 (all bits zero).

A pixel scored without statistics, because its half is not valid or a W or
mu read for it finds an uncorrectable word (sections 4.2 and 7), has zero
operands, F_k = 0 for every k and no valid target. It passes no target and is
not excluded by any f_k, and in mode 2 its pixel record follows section 4.3
with d = 0.

The target record has type 3 and the fields below. The no_stats bit of a
target record is always 0.

========= ========== ======================================================================
Bits      Field      Content
========= ========== ======================================================================
127:126   type       3
125:115   line       line number, bits 10:0
114:112   target     index k of the best passing target
111       sat        as in the pixel record
110       uncorr     as in the pixel record
109       no_stats   0
108       stale      as in the pixel record
107       host       as in the pixel record
106:96    pixel      pixel index
95:64     score      f_k as IEEE-754 binary32
63:0      time       time tag of the line
========= ========== ======================================================================

12.4 Signature table and commit
-------------------------------

The signatures are kept in a signature table of TARGETS x D words with an
active and a shadow copy, like the band map. The host writes t_k of band b
to word k x D + b of the shadow copy and sets the enabled targets in
TARGET_EN. CMD.SIG_COMMIT takes effect at cycle 0 of the next first line of a
block, before the first run of that block starts. The copies then swap,
TARGET_EN with them, and a background copy refreshes the new shadow from the
new active copy. A status bit shows a commit that waits for its block, and
the signature generation steps by one with every commit that takes effect.
Runs read the active copy, so a commit reaches the records through the next
good run of each segment, and the generation beside the active half shows
which signatures it holds. A statistics restart, a band-map commit or a
change of mode leaves the signatures as they are.

Host writes to the shadow copy and TARGET_EN are refused from the commit
until the background copy ends, so no write is lost to the copy. Both copies
are SECDED RAMs with write-back, cleared by a reset sweep and swept by their
walkers in idle cycles.

A factorization run reads one word of the active copy in any cycle and gets
it two cycles later with its uncorrectable flag. Runs are never delayed. The
background copy pauses for a run read or a waiting host access, a host access
waits for a copy write, and the walkers take the cycles left. A run read of
an uncorrectable word sets the table error status until a commit takes
effect. The copy select, the write steering, the request and the generation
count are triplicated.

12.5 Filter formation
---------------------

A run forms the filter of every target enabled in TARGET_EN from its own W
and mu and the signature t_k of the active copy. It computes g_k = W a_k and
q_k = \|g_k\|\ :sup:`2`, and v_k = W\ :sup:`T` g_k / q_k, rounds v_k to the
mantissas vm_kb with one exponent ev_k in the legal range, forms c_k exactly
from the stored mantissas and mu, and writes them with W and mu to the
inactive half. The steps and their roundings are given in section 10.

12.6 Errors
-----------

Each per-target outcome below clears the target's bit in the target mask of
the half that the run writes, is counted for that target and sets the
target's status. The run's W, mu and RX result and its other targets stand.
The word errors of the mode follow the table.

======================================================= ==================================================
Event                                                   Action
======================================================= ==================================================
Target not enabled in TARGET_EN                         per-target outcome
q_k not positive or too small (section 10)              per-target outcome
ev_k outside EV_MIN to EV_MAX                           per-target outcome
Uncorrectable signature word read by a run              per-target outcome, logged and counted
Uncorrectable mu word of the active half                half invalid for the rest of the block, slots
                                                        from the one that finds it scored without
                                                        statistics and without targets (section 7)
Uncorrectable mu word of the inactive half              half invalid and not pending
Uncorrectable signature word found by the walker        logged and counted once (section 7), and the
                                                        next run that reads it fails that target
======================================================= ==================================================

12.7 Build parameter TARGETS
----------------------------

TARGETS, 0 to 8, sets the number of target slots. A build with TARGETS 0 has
no matched-filter logic, memory or register and is the block of release 1.1,
bit for bit and cycle for cycle. The units take TARGETS with a default of 0,
while the top level does not take it yet, so the block builds with TARGETS 0
until the mode is integrated. The default is then 4. Ports sized by TARGETS
are max(TARGETS, 1) bits wide, with the unused bit tied off when TARGETS
is 0.
