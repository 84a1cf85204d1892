[options]
mode bmc
depth 180

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS ino_pkg.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_sequencer.sv sequencer_formal.sv --top sequencer_formal
prep -top sequencer_formal

[files]
../../rtl/pkg/ino_pkg.sv
../../rtl/prim/ino_tmr_copy.sv
../../rtl/prim/ino_tmr_reg.sv
../../rtl/seq/ino_sequencer.sv
sequencer_formal.sv
