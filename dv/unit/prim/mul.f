../../../rtl/prim/ino_mul.sv
