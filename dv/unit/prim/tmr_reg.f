../../../rtl/prim/ino_tmr_copy.sv
../../../rtl/prim/ino_tmr_reg.sv
