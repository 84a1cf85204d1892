# Sequencer fixed start latency and schedule, unbounded by k-induction of
# depth 4. Task prove is the small build with the smallest window (PIXELS 16,
# DET_BANDS 8, LANES 4, BLOCK_LINES 2, WINDOW_BLOCKS 2). The other tasks take
# the default, odd, min and max builds (PIXELS / DET_BANDS / LANES /
# BLOCK_LINES of 1024 / 64 / 4 / 8, 20 / 12 / 3 / 3, 16 / 8 / 1 / 2 and
# 2048 / 64 / 8 / 16).
# In the default and max builds LINE_MIN equals the schedule length, so lines
# can follow back to back.
[tasks]
prove
default
odd
min
max

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
prove: read_slang -D SYNTHESIS ino_pkg.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_sequencer.sv sequencer_formal.sv --top sequencer_formal
default: read_slang -D SYNTHESIS -G PIXELS=1024 -G DET_BANDS=64 -G LANES=4 -G BLOCK_LINES=8 ino_pkg.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_sequencer.sv sequencer_formal.sv --top sequencer_formal
odd: read_slang -D SYNTHESIS -G PIXELS=20 -G DET_BANDS=12 -G LANES=3 -G BLOCK_LINES=3 ino_pkg.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_sequencer.sv sequencer_formal.sv --top sequencer_formal
min: read_slang -D SYNTHESIS -G PIXELS=16 -G DET_BANDS=8 -G LANES=1 -G BLOCK_LINES=2 ino_pkg.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_sequencer.sv sequencer_formal.sv --top sequencer_formal
max: read_slang -D SYNTHESIS -G PIXELS=2048 -G DET_BANDS=64 -G LANES=8 -G BLOCK_LINES=16 ino_pkg.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_sequencer.sv sequencer_formal.sv --top sequencer_formal
prep -top sequencer_formal

[files]
../../rtl/pkg/ino_pkg.sv
../../rtl/prim/ino_tmr_copy.sv
../../rtl/prim/ino_tmr_reg.sv
../../rtl/seq/ino_sequencer.sv
sequencer_formal.sv
