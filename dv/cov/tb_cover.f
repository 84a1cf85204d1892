// ============================================================================
// tb_cover.f : top-level testbench with the cover points
// ============================================================================
-F ../tb/tb.f
../tb/ino_rxd_cover.sv
../tb/ino_factor_cover.sv
