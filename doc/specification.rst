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
SEGMENTS       4       1 to 8, see section 11.1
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
SC (SLOT_CYCLES)    max(W_WORDS + D/4 + 6, RING_WORDS + 6, D x WPB + 10)     542
LANE_D              W_WORDS + D/4 + 10                                       546
REC_BASE            10 + 2 x SC + 3 + LANE_D + 3                             1,646
SCAT_OFF            3 + LANE_D + LANES + 4                                   557
SCHED_CYCLES        (SLOTS + 2) x SC + SCAT_OFF + 8                          140,401
FACTOR_CYCLES       floor(D\ :sup:`3` / 3) + 16 x T + 4096                   124,757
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
factorization engine must meet, including one restart.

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
2\ :sup:`16`, so the numbering can wrap. Word w < W_WORDS holds the sums of x_i x_j for packed entries
e = i(i+1)/2 + j at word floor(e / 4), value e mod 4. The last D/4 words hold
the band sums. The count, block number, state (free, accumulating, complete
or dead) and epoch of every entry are held in triplicated registers. The
window is never kept as a running sum.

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
(section 10.9).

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
mu bank        valid          the cycles without a mu read      ceil(D / (SC - D)) x SC             542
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
slots belong to the walker entirely. The W bank has the longest period because the transform
takes most of each slot. An inactive bank is never read by an owner, and
step 5 of a run writes each of its words once, so its walker needs at most
2 x W_WORDS or 2 x D cycles, which is within the period of the active bank.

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
Uncorrectable ring word read by a run            entry dead, the run restarts its collect step once (section 10.9)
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
cycle of a swap is swapped in at the next block. The host-loaded bit of the
records follows section 3.1. A host bank that turns invalid after an
uncorrectable word gives records with the no-statistics bit and without the
host-loaded bit from the pixel slot that loses its statistics on.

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
Thresholds and SAT_LEVEL take effect at the next first beat without a
restart, and so does the mask, after its commit lead.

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
5    Output     W scaled and normalized, written with mu to the inactive bank
==== ========== ================================================================

Steps 1 and 2 run once more from step 1 after the first ring error of a run
(section 10.9). The run start is cycle 0, and with P, C, I and O the lengths
of a pass of steps 1 and 2 and of steps 3, 4 and 5, the steps start at the
cycles below. A repeated pass starts at cycle 3 + P and moves every later
cycle by P + 1.

============ =======================
Event        Cycle
============ =======================
Step 1       2
Step 3       3 + P
Step 4       4 + P + C
Step 5       5 + P + C + I
Run end      6 + P + C + I + O
============ =======================

In the run end cycle the inactive bank is marked valid and pending. The
lengths depend on D alone and are computed by the package. The values for
the tested triangles are given below.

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

as 24-bit signed mantissas and the bank exponent, and mu_j. The bank's window
field is the window mask of the pass that produced the result, in which bit
WINDOW_BLOCKS - a is set when the block a blocks before block k was live at
the start of that pass (a = 1 to WINDOW_BLOCKS).
The pending flag is set when the last word is written.

10.9 Failures and modes
-----------------------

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
HOST_MODE, upload or pending bank, end of step 4 run discarded without a bank write, FACT_DISCARDS counts, causes in FACT_STATUS
HOST_MODE or an open upload in a cycle of step 5 run ended at once, no further bank write, FACT_STOPS counts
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

10.10 Work RAM
--------------

The work RAM is a single-port SRAM of 2T + D words of 32 bits with a Hsiao
code of 7 check bits. Words 0 to T - 1 hold Am in packed row-major order,
overwritten in place by Lq, with R_j in the diagonal word of column j. Words T
to 2T - 1 hold Wq in the same order, and words 2T to 2T + D - 1 hold mu.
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
rules of section 10.9, and the other segments swap as usual. A discard
checks segment g's pending flag. An uncorrectable word in region g of a
ring entry marks only segment g of that entry dead, with its count, whatever
reader finds it, and a run of segment g sees a ring error only in region g.
An uncorrectable word in segment g's W or mu RAM affects segment g alone:
from the read that finds it, the slots of segment g are scored without
statistics under the rule of section 7, and slots of other segments keep
theirs.

A window count below MIN_COUNT restarts the statistics in the global mode as
in section 10.9. In the segmented mode it restarts segment g alone at cycle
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
