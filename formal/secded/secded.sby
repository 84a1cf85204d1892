[tasks]
w32_single
w32_double
w76_single
w76_double
w96_single
w96_double
w128_single
w128_double
w192_single
w192_double
w32_single_data
w32_double_data
w76_single_data

[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
w32_single: read_slang -G DATA_W=32 ino_secded_pkg.sv ino_secded_enc.sv --top ino_secded_enc
w32_single: prep -top ino_secded_enc
w32_single: select -assert-none t:* t:$xor %d
w32_single: design -reset
w32_single: read_slang -G DATA_W=32 -G FLIPS=1 -G FREE_DATA=0 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w32_double: read_slang -G DATA_W=32 ino_secded_pkg.sv ino_secded_enc.sv --top ino_secded_enc
w32_double: prep -top ino_secded_enc
w32_double: select -assert-none t:* t:$xor %d
w32_double: design -reset
w32_double: read_slang -G DATA_W=32 -G FLIPS=2 -G FREE_DATA=0 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w76_single: read_slang -G DATA_W=76 ino_secded_pkg.sv ino_secded_enc.sv --top ino_secded_enc
w76_single: prep -top ino_secded_enc
w76_single: select -assert-none t:* t:$xor %d
w76_single: design -reset
w76_single: read_slang -G DATA_W=76 -G FLIPS=1 -G FREE_DATA=0 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w76_double: read_slang -G DATA_W=76 ino_secded_pkg.sv ino_secded_enc.sv --top ino_secded_enc
w76_double: prep -top ino_secded_enc
w76_double: select -assert-none t:* t:$xor %d
w76_double: design -reset
w76_double: read_slang -G DATA_W=76 -G FLIPS=2 -G FREE_DATA=0 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w96_single: read_slang -G DATA_W=96 ino_secded_pkg.sv ino_secded_enc.sv --top ino_secded_enc
w96_single: prep -top ino_secded_enc
w96_single: select -assert-none t:* t:$xor %d
w96_single: design -reset
w96_single: read_slang -G DATA_W=96 -G FLIPS=1 -G FREE_DATA=0 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w96_double: read_slang -G DATA_W=96 ino_secded_pkg.sv ino_secded_enc.sv --top ino_secded_enc
w96_double: prep -top ino_secded_enc
w96_double: select -assert-none t:* t:$xor %d
w96_double: design -reset
w96_double: read_slang -G DATA_W=96 -G FLIPS=2 -G FREE_DATA=0 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w128_single: read_slang -G DATA_W=128 ino_secded_pkg.sv ino_secded_enc.sv --top ino_secded_enc
w128_single: prep -top ino_secded_enc
w128_single: select -assert-none t:* t:$xor %d
w128_single: design -reset
w128_single: read_slang -G DATA_W=128 -G FLIPS=1 -G FREE_DATA=0 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w128_double: read_slang -G DATA_W=128 ino_secded_pkg.sv ino_secded_enc.sv --top ino_secded_enc
w128_double: prep -top ino_secded_enc
w128_double: select -assert-none t:* t:$xor %d
w128_double: design -reset
w128_double: read_slang -G DATA_W=128 -G FLIPS=2 -G FREE_DATA=0 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w192_single: read_slang -G DATA_W=192 ino_secded_pkg.sv ino_secded_enc.sv --top ino_secded_enc
w192_single: prep -top ino_secded_enc
w192_single: select -assert-none t:* t:$xor %d
w192_single: design -reset
w192_single: read_slang -G DATA_W=192 -G FLIPS=1 -G FREE_DATA=0 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w192_double: read_slang -G DATA_W=192 ino_secded_pkg.sv ino_secded_enc.sv --top ino_secded_enc
w192_double: prep -top ino_secded_enc
w192_double: select -assert-none t:* t:$xor %d
w192_double: design -reset
w192_double: read_slang -G DATA_W=192 -G FLIPS=2 -G FREE_DATA=0 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w32_single_data: read_slang -G DATA_W=32 -G FLIPS=1 -G FREE_DATA=1 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w32_double_data: read_slang -G DATA_W=32 -G FLIPS=2 -G FREE_DATA=1 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w76_single_data: read_slang -G DATA_W=76 -G FLIPS=1 -G FREE_DATA=1 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
prep -top secded_formal

[files]
../../rtl/prim/ino_secded_pkg.sv
../../rtl/prim/ino_secded_enc.sv
../../rtl/prim/ino_secded_dec.sv
secded_formal.sv
