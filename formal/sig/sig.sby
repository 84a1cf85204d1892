# Signature table at TARGETS 2 and DET_BANDS 8 (16 words a copy), unbounded
# by k-induction of depth 24, which covers the reset sweep. Run reads, block
# starts, commits and host accesses are free within the rules of the
# harness. Task access proves that each RAM copy takes at most one access a
# cycle and that only the shadow is written after the sweep. Task commit
# proves that a swap comes only at a block start after a request, that an
# open request swaps at the first block start with the table idle, and that
# the generation and copy select change with each swap exactly once. The
# outputs of the RAM wrappers are cut, so read data and error reports are
# free.
[tasks]
access
commit

[options]
mode prove
depth 24

[engines]
smtbmc yices

[script]
access: read_slang -D SYNTHESIS -D ACCESS ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_macro.sv ino_ram_sp.sv ino_scrub_walker.sv ino_edac_ram.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_sig_table.sv sig_formal.sv --top sig_formal
commit: read_slang -D SYNTHESIS -D COMMIT ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_macro.sv ino_ram_sp.sv ino_scrub_walker.sv ino_edac_ram.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_sig_table.sv sig_formal.sv --top sig_formal
cutpoint w:u_dut.g_copy*.u_edac.o_*
prep -top sig_formal

[files]
../../rtl/pkg/ino_pkg.sv
../../rtl/prim/ino_secded_pkg.sv
../../rtl/prim/ino_secded_enc.sv
../../rtl/prim/ino_secded_dec.sv
../../rtl/prim/ino_ram_pkg.sv
../../rtl/prim/ino_ram_macro.sv
../../rtl/prim/ino_ram_sp.sv
../../rtl/prim/ino_scrub_walker.sv
../../rtl/prim/ino_edac_ram.sv
../../rtl/prim/ino_tmr_copy.sv
../../rtl/prim/ino_tmr_reg.sv
../../rtl/sig/ino_sig_table.sv
sig_formal.sv
