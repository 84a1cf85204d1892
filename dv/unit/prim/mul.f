../../../rtl/pkg/ino_pkg.sv
../../../rtl/prim/ino_mul.sv
