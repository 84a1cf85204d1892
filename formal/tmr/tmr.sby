# Single upsets in a triplicated register, WIDTH 3, unbounded (PDR)
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 6

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang ino_tmr_copy.sv ino_tmr_reg.sv tmr_formal.sv --top tmr_formal
cutpoint w:u_reg.u_copy_0.i_d w:u_reg.u_copy_1.i_d w:u_reg.u_copy_2.i_d
prep -top tmr_formal

[files]
../../rtl/prim/ino_tmr_copy.sv
../../rtl/prim/ino_tmr_reg.sv
tmr_formal.sv
