../../../rtl/prim/ino_ram_pkg.sv
../../../rtl/prim/ino_ram_sp.sv
