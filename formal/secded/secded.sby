# SECDED codec at every data width of the default build: 10 (band map),
# 32 (mask, mu, work RAM), 69 (row accumulator), 76 (transposer), 96 (W),
# 128 (each half of an event FIFO word, 137-bit codewords) and 192 (ring).
# Every single flip is corrected and every double flip detected, for free
# data, except double flips at 96, 128 and 192 bits, which make proves with
# zero data and a check that the encoder is XOR only (linear). The free-data
# double-flip tasks at those widths are listed last and run by make
# secded-long. A combinational proof needs depth 1.
[tasks]
w10_single
w32_single
w69_single
w76_single
w96_single
w128_single
w192_single
w10_double
w32_double
w69_double_0
w69_double_1
w69_double_2
w76_double_0
w76_double_1
w76_double_2
w96_double_zero
w128_double_zero
w192_double_zero
w96_double_0
w96_double_1
w96_double_2
w96_double_3
w128_double_0
w128_double_1
w128_double_2
w128_double_3
w128_double_4
w192_double_0
w192_double_1
w192_double_2
w192_double_3
w192_double_4
w192_double_5
w192_double_6

[options]
mode bmc
depth 1

[engines]
smtbmc yices

[script]
w10_single: read_slang -G DATA_W=10 -G FLIPS=1 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w32_single: read_slang -G DATA_W=32 -G FLIPS=1 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w69_single: read_slang -G DATA_W=69 -G FLIPS=1 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w76_single: read_slang -G DATA_W=76 -G FLIPS=1 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w96_single: read_slang -G DATA_W=96 -G FLIPS=1 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w128_single: read_slang -G DATA_W=128 -G FLIPS=1 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w192_single: read_slang -G DATA_W=192 -G FLIPS=1 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w10_double: read_slang -G DATA_W=10 -G FLIPS=2 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w32_double: read_slang -G DATA_W=32 -G FLIPS=2 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w69_double_0: read_slang -G DATA_W=69 -G FLIPS=2 -G FIRST=0 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w69_double_1: read_slang -G DATA_W=69 -G FLIPS=2 -G FIRST=1 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w69_double_2: read_slang -G DATA_W=69 -G FLIPS=2 -G FIRST=2 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w76_double_0: read_slang -G DATA_W=76 -G FLIPS=2 -G FIRST=0 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w76_double_1: read_slang -G DATA_W=76 -G FLIPS=2 -G FIRST=1 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w76_double_2: read_slang -G DATA_W=76 -G FLIPS=2 -G FIRST=2 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w96_double_zero: read_slang -G DATA_W=96 ino_secded_pkg.sv ino_secded_enc.sv --top ino_secded_enc
w96_double_zero: prep -top ino_secded_enc
w96_double_zero: select -assert-none t:* t:$xor %d
w96_double_zero: design -reset
w96_double_zero: read_slang -G DATA_W=96 -G FLIPS=2 -G FREE=0 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w128_double_zero: read_slang -G DATA_W=128 ino_secded_pkg.sv ino_secded_enc.sv --top ino_secded_enc
w128_double_zero: prep -top ino_secded_enc
w128_double_zero: select -assert-none t:* t:$xor %d
w128_double_zero: design -reset
w128_double_zero: read_slang -G DATA_W=128 -G FLIPS=2 -G FREE=0 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w192_double_zero: read_slang -G DATA_W=192 ino_secded_pkg.sv ino_secded_enc.sv --top ino_secded_enc
w192_double_zero: prep -top ino_secded_enc
w192_double_zero: select -assert-none t:* t:$xor %d
w192_double_zero: design -reset
w192_double_zero: read_slang -G DATA_W=192 -G FLIPS=2 -G FREE=0 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w96_double_0: read_slang -G DATA_W=96 -G FLIPS=2 -G FIRST=0 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w96_double_1: read_slang -G DATA_W=96 -G FLIPS=2 -G FIRST=1 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w96_double_2: read_slang -G DATA_W=96 -G FLIPS=2 -G FIRST=2 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w96_double_3: read_slang -G DATA_W=96 -G FLIPS=2 -G FIRST=3 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w128_double_0: read_slang -G DATA_W=128 -G FLIPS=2 -G FIRST=0 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w128_double_1: read_slang -G DATA_W=128 -G FLIPS=2 -G FIRST=1 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w128_double_2: read_slang -G DATA_W=128 -G FLIPS=2 -G FIRST=2 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w128_double_3: read_slang -G DATA_W=128 -G FLIPS=2 -G FIRST=3 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w128_double_4: read_slang -G DATA_W=128 -G FLIPS=2 -G FIRST=4 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w192_double_0: read_slang -G DATA_W=192 -G FLIPS=2 -G FIRST=0 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w192_double_1: read_slang -G DATA_W=192 -G FLIPS=2 -G FIRST=1 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w192_double_2: read_slang -G DATA_W=192 -G FLIPS=2 -G FIRST=2 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w192_double_3: read_slang -G DATA_W=192 -G FLIPS=2 -G FIRST=3 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w192_double_4: read_slang -G DATA_W=192 -G FLIPS=2 -G FIRST=4 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w192_double_5: read_slang -G DATA_W=192 -G FLIPS=2 -G FIRST=5 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
w192_double_6: read_slang -G DATA_W=192 -G FLIPS=2 -G FIRST=6 ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv secded_formal.sv --top secded_formal
prep -top secded_formal
opt_balance_tree
opt -full

[files]
../../rtl/prim/ino_secded_pkg.sv
../../rtl/prim/ino_secded_enc.sv
../../rtl/prim/ino_secded_dec.sv
secded_formal.sv
