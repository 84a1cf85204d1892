// ============================================================================
// seq.f : sequencer unit bench sources
// ============================================================================
../../rtl/pkg/ino_pkg.sv
../../rtl/prim/ino_tmr_copy.sv
../../rtl/prim/ino_tmr_reg.sv
../../rtl/seq/ino_seq_segments.sv
../../rtl/seq/ino_sequencer.sv
../unit/seq/ino_sequencer_tb.sv
