# Sequencer fixed start latency and schedule. Build PIXELS 16, DET_BANDS 8,
# LANES 4, BLOCK_LINES 2, WINDOW_BLOCKS 2 (the small build with the smallest
# window). Unbounded, k-induction of depth 4.
[tasks]
prove

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS ino_pkg.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_sequencer.sv sequencer_formal.sv --top sequencer_formal
prep -top sequencer_formal

[files]
../../rtl/pkg/ino_pkg.sv
../../rtl/prim/ino_tmr_copy.sv
../../rtl/prim/ino_tmr_reg.sv
../../rtl/seq/ino_sequencer.sv
sequencer_formal.sv
