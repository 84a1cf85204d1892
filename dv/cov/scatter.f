// ============================================================================
// scatter.f : scatter accumulator bench sources, by segment
// ============================================================================
../../rtl/pkg/ino_pkg.sv
../../rtl/prim/ino_tmr_copy.sv
../../rtl/prim/ino_tmr_reg.sv
../../rtl/prim/ino_mul.sv
../../rtl/stats/ino_scatter_lane.sv
../../rtl/stats/ino_scatter_accum.sv
../unit/stats/tb_seg_model.sv
../unit/stats/tb_stats.sv
