// ============================================================================
// stats.f : scatter and ring unit bench sources
// ============================================================================
../../rtl/pkg/ino_pkg.sv
../../rtl/prim/ino_ram_pkg.sv
../../rtl/prim/ino_secded_pkg.sv
../../rtl/prim/ino_secded_enc.sv
../../rtl/prim/ino_secded_dec.sv
../../rtl/prim/ino_ram_macro.sv
../../rtl/prim/ino_ram_sp.sv
../../rtl/prim/ino_scrub_walker.sv
../../rtl/prim/ino_tmr_copy.sv
../../rtl/prim/ino_tmr_reg.sv
../../rtl/prim/ino_mul.sv
../../rtl/prim/ino_edac_ram.sv
../../rtl/stats/ino_scatter_lane.sv
../../rtl/stats/ino_scatter_accum.sv
../../rtl/stats/ino_stat_ring_table.sv
../../rtl/stats/ino_stat_ring_window.sv
../../rtl/stats/ino_stat_ring_host.sv
../../rtl/stats/ino_stat_ring.sv
../unit/stats/tb_seg_model.sv
../unit/stats/tb_stats.sv
