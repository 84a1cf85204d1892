// ============================================================================
// ingest.f : ingest unit bench sources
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
../../rtl/ingest/ino_ingest_pkg.sv
../../rtl/ingest/ino_table_ram.sv
../../rtl/ingest/ino_row_accum.sv
../../rtl/ingest/ino_ingest.sv
