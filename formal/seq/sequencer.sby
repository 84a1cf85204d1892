# Sequencer fixed start latency, schedule and segment schedule, unbounded by
# k-induction of depth 4. Task prove is the small build with the smallest
# window (PIXELS 16, DET_BANDS 8, LANES 4, BLOCK_LINES 2, WINDOW_BLOCKS 2,
# SEGMENTS 2). The other tasks take the default, odd, min and max builds
# (PIXELS / DET_BANDS / LANES / BLOCK_LINES / SEGMENTS of 1024 / 64 / 4 / 8 / 4,
# 20 / 12 / 3 / 3 / 3, 16 / 8 / 1 / 2 / 2 and 2048 / 64 / 8 / 16 / 8), and
# task runs a build with two run slots a line (544 / 8 / 1 / 2 / 3).
# In the default and max builds LINE_MIN equals the schedule length, so lines
# can follow back to back.
[tasks]
prove
default
odd
min
max
runs

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -G SEGMENTS=2 ino_pkg.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_seq_segments.sv ino_sequencer.sv sequencer_formal.sv --top sequencer_formal
default: read_slang -D SYNTHESIS -G PIXELS=1024 -G DET_BANDS=64 -G LANES=4 -G BLOCK_LINES=8 -G SEGMENTS=4 ino_pkg.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_seq_segments.sv ino_sequencer.sv sequencer_formal.sv --top sequencer_formal
odd: read_slang -D SYNTHESIS -G PIXELS=20 -G DET_BANDS=12 -G LANES=3 -G BLOCK_LINES=3 -G SEGMENTS=3 ino_pkg.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_seq_segments.sv ino_sequencer.sv sequencer_formal.sv --top sequencer_formal
min: read_slang -D SYNTHESIS -G PIXELS=16 -G DET_BANDS=8 -G LANES=1 -G BLOCK_LINES=2 -G SEGMENTS=2 ino_pkg.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_seq_segments.sv ino_sequencer.sv sequencer_formal.sv --top sequencer_formal
max: read_slang -D SYNTHESIS -G PIXELS=2048 -G DET_BANDS=64 -G LANES=8 -G BLOCK_LINES=16 -G SEGMENTS=8 ino_pkg.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_seq_segments.sv ino_sequencer.sv sequencer_formal.sv --top sequencer_formal
runs: read_slang -D SYNTHESIS -G PIXELS=544 -G DET_BANDS=8 -G LANES=1 -G BLOCK_LINES=2 -G SEGMENTS=3 ino_pkg.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_seq_segments.sv ino_sequencer.sv sequencer_formal.sv --top sequencer_formal
prep -top sequencer_formal

[files]
../../rtl/pkg/ino_pkg.sv
../../rtl/prim/ino_tmr_copy.sv
../../rtl/prim/ino_tmr_reg.sv
../../rtl/seq/ino_seq_segments.sv
../../rtl/seq/ino_sequencer.sv
sequencer_formal.sv
