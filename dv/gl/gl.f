../../rtl/pkg/ino_pkg.sv
../unit/prim/fakeram7_models.sv
../tb/ino_rxd_tb.sv
