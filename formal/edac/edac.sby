# SECDED RAM wrapper, WORDS 4, DATA_W 8, write-back on, walker on, one or
# two parts. Unbounded, k-induction of depth 4, with a cover run to show
# that flips, corrections and write-backs are reached. The once tasks let a
# write flip two bits and prove that a bad word is reported once until it is
# rewritten, with a cover run that reaches a report while another is held.
# The upset tasks prove the properties of the split tasks while one bit of
# one copy of a triplicated register may flip in any cycle, with a cover
# run that reaches such flips during a capture and a write-back.
[tasks]
split1
split2
split1_cover
once1
once2
once1_cover
upset1
upset2
upset1_cover

[options]
split1: mode prove
split1: depth 4
split2: mode prove
split2: depth 4
split1_cover: mode cover
split1_cover: depth 8
once1: mode prove
once1: depth 4
once2: mode prove
once2: depth 4
once1_cover: mode cover
once1_cover: depth 10
upset1: mode prove
upset1: depth 4
upset2: mode prove
upset2: depth 4
upset1_cover: mode cover
upset1_cover: depth 8

[engines]
split1: smtbmc yices
split2: smtbmc yices
split1_cover: smtbmc yices
once1: smtbmc yices
once2: smtbmc yices
once1_cover: smtbmc yices
upset1: smtbmc yices
upset2: smtbmc yices
upset1_cover: smtbmc yices

[script]
split1: read_slang -G SPLIT=1 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_sp.sv ino_scrub_walker.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_edac_ram.sv edac_formal.sv --top edac_formal
split1_cover: read_slang -G SPLIT=1 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_sp.sv ino_scrub_walker.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_edac_ram.sv edac_formal.sv --top edac_formal
split2: read_slang -G SPLIT=2 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_sp.sv ino_scrub_walker.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_edac_ram.sv edac_formal.sv --top edac_formal
once1: read_slang -D ONCE -G SPLIT=1 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_sp.sv ino_scrub_walker.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_edac_ram.sv edac_formal.sv --top edac_formal
once1_cover: read_slang -D ONCE -G SPLIT=1 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_sp.sv ino_scrub_walker.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_edac_ram.sv edac_formal.sv --top edac_formal
once2: read_slang -D ONCE -G SPLIT=2 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_sp.sv ino_scrub_walker.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_edac_ram.sv edac_formal.sv --top edac_formal
upset1: read_slang -D UPSET -G SPLIT=1 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_sp.sv ino_scrub_walker.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_edac_ram.sv edac_formal.sv --top edac_formal
upset1_cover: read_slang -D UPSET -G SPLIT=1 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_sp.sv ino_scrub_walker.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_edac_ram.sv edac_formal.sv --top edac_formal
upset2: read_slang -D UPSET -G SPLIT=2 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_sp.sv ino_scrub_walker.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_edac_ram.sv edac_formal.sv --top edac_formal
cutpoint w:u_edac.u_ram.i_wdata
upset1: cutpoint w:u_edac.u_read_reg.u_copy_*.i_d w:u_edac.g_hold.u_hold_*_reg.u_copy_*.i_d
upset1_cover: cutpoint w:u_edac.u_read_reg.u_copy_*.i_d w:u_edac.g_hold.u_hold_*_reg.u_copy_*.i_d
upset2: cutpoint w:u_edac.u_read_reg.u_copy_*.i_d w:u_edac.g_hold.u_hold_*_reg.u_copy_*.i_d
prep -top edac_formal

[files]
../../rtl/pkg/ino_pkg.sv
../../rtl/prim/ino_secded_pkg.sv
../../rtl/prim/ino_secded_enc.sv
../../rtl/prim/ino_secded_dec.sv
../../rtl/prim/ino_ram_pkg.sv
../../rtl/prim/ino_ram_sp.sv
../../rtl/prim/ino_scrub_walker.sv
../../rtl/prim/ino_tmr_copy.sv
../../rtl/prim/ino_tmr_reg.sv
../../rtl/prim/ino_edac_ram.sv
edac_formal.sv
