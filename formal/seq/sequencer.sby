# Sequencer fixed start latency and schedule, unbounded by k-induction of
# depth 4. Task prove is the small build with the smallest window (PIXELS 16,
# DET_BANDS 8, LANES 4, BLOCK_LINES 2, WINDOW_BLOCKS 2). Task default is the
# default build (PIXELS 1024, DET_BANDS 64, LANES 4, BLOCK_LINES 8), where
# LINE_MIN equals the schedule length and lines can follow back to back.
[tasks]
prove
default

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
prove: read_slang -D SYNTHESIS ino_pkg.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_sequencer.sv sequencer_formal.sv --top sequencer_formal
default: read_slang -D SYNTHESIS -G PIXELS=1024 -G DET_BANDS=64 -G LANES=4 -G BLOCK_LINES=8 ino_pkg.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_sequencer.sv sequencer_formal.sv --top sequencer_formal
prep -top sequencer_formal

[files]
../../rtl/pkg/ino_pkg.sv
../../rtl/prim/ino_tmr_copy.sv
../../rtl/prim/ino_tmr_reg.sv
../../rtl/seq/ino_sequencer.sv
sequencer_formal.sv
