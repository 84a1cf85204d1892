../../../rtl/pkg/ino_pkg.sv
../../../rtl/prim/ino_secded_pkg.sv
../../../rtl/prim/ino_secded_enc.sv
../../../rtl/prim/ino_secded_dec.sv
../../../rtl/prim/ino_ram_pkg.sv
../../../rtl/prim/ino_ram_sp.sv
../../../rtl/prim/ino_scrub_walker.sv
../../../rtl/prim/ino_edac_ram.sv
../../../rtl/prim/ino_tmr_copy.sv
../../../rtl/prim/ino_tmr_reg.sv
../../../rtl/sig/ino_sig_table.sv
