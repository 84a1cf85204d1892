../../../rtl/pkg/ino_pkg.sv
../../../rtl/prim/ino_error_log.sv
