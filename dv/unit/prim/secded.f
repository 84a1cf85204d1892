../../../rtl/prim/ino_secded_pkg.sv
../../../rtl/prim/ino_secded_enc.sv
../../../rtl/prim/ino_secded_dec.sv
tb_secded.sv
