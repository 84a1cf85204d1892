# SECDED codec, SAT proofs beside the BDD proofs of the make file. Every
# single flip at 10 to 192 bits and every double flip at 10, 32, 69 and 76
# bits is corrected or detected for free data. These tasks lean on Yosys's
# experimental XOR-tree balancing to finish, and the wider double flips gave
# no answer with any engine, so those widths are left to the BDD proofs.
# A combinational proof needs depth 1.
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
prep -top secded_formal
opt_balance_tree
opt -full

[files]
../../rtl/prim/ino_secded_pkg.sv
../../rtl/prim/ino_secded_enc.sv
../../rtl/prim/ino_secded_dec.sv
secded_formal.sv
