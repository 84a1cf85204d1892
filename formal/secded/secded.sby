[tasks]
w32
w76
w96
w128
w192

[options]
mode prove

[engines]
smtbmc bitwuzla

[script]
w32:  read_slang -G DATA_W=32  ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w76:  read_slang -G DATA_W=76  ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w96:  read_slang -G DATA_W=96  ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w128: read_slang -G DATA_W=128 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w192: read_slang -G DATA_W=192 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
prep -top secded_formal

[files]
../../rtl/prim/ino_secded_pkg.sv
../../rtl/prim/ino_secded_enc.sv
../../rtl/prim/ino_secded_dec.sv
secded_formal.sv
