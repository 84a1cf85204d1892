// ============================================================================
// transposer.f : transposer unit bench sources
// ============================================================================
../../rtl/pkg/ino_pkg.sv
../../rtl/prim/ino_secded_pkg.sv
../../rtl/prim/ino_ram_pkg.sv
../../rtl/prim/ino_edac_ram.sv
../../rtl/prim/ino_error_log.sv
../../rtl/prim/ino_mul.sv
../../rtl/prim/ino_ram_macro.sv
../../rtl/prim/ino_ram_sp.sv
../../rtl/prim/ino_scrub_walker.sv
../../rtl/prim/ino_secded_dec.sv
../../rtl/prim/ino_secded_enc.sv
../../rtl/prim/ino_tmr_copy.sv
../../rtl/prim/ino_tmr_reg.sv
../../rtl/seq/ino_seq_segments.sv
../../rtl/seq/ino_sequencer.sv
../../rtl/transposer/ino_transposer.sv
../unit/transposer/ino_transposer_tb.sv
