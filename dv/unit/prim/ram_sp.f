../../../rtl/prim/ino_ram_pkg.sv
../../../rtl/prim/ino_tmr_copy.sv
../../../rtl/prim/ino_tmr_reg.sv
../../../rtl/prim/ino_ram_sp.sv
