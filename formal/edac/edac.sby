# SECDED RAM wrapper, WORDS 4, DATA_W 8, write-back on, walker on, one or
# two parts. Unbounded, k-induction of depth 4, with a cover run to show
# that flips, corrections and write-backs are reached. The once tasks let a
# write flip two bits and prove that a bad word is reported once until it is
# rewritten, with a cover run that reaches a report while another is held.
[tasks]
split1
split2
split1_cover
once1
once2
once1_cover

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

[engines]
split1: smtbmc yices
split2: smtbmc yices
split1_cover: smtbmc yices
once1: smtbmc yices
once2: smtbmc yices
once1_cover: smtbmc yices

[script]
split1: read_slang -G SPLIT=1 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_sp.sv ino_scrub_walker.sv ino_edac_ram.sv edac_formal.sv --top edac_formal
split1_cover: read_slang -G SPLIT=1 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_sp.sv ino_scrub_walker.sv ino_edac_ram.sv edac_formal.sv --top edac_formal
split2: read_slang -G SPLIT=2 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_sp.sv ino_scrub_walker.sv ino_edac_ram.sv edac_formal.sv --top edac_formal
once1: read_slang -D ONCE -G SPLIT=1 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_sp.sv ino_scrub_walker.sv ino_edac_ram.sv edac_formal.sv --top edac_formal
once1_cover: read_slang -D ONCE -G SPLIT=1 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_sp.sv ino_scrub_walker.sv ino_edac_ram.sv edac_formal.sv --top edac_formal
once2: read_slang -D ONCE -G SPLIT=2 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_sp.sv ino_scrub_walker.sv ino_edac_ram.sv edac_formal.sv --top edac_formal
cutpoint w:u_edac.u_ram.i_wdata
prep -top edac_formal

[files]
../../rtl/pkg/ino_pkg.sv
../../rtl/prim/ino_secded_pkg.sv
../../rtl/prim/ino_secded_enc.sv
../../rtl/prim/ino_secded_dec.sv
../../rtl/prim/ino_ram_pkg.sv
../../rtl/prim/ino_ram_sp.sv
../../rtl/prim/ino_scrub_walker.sv
../../rtl/prim/ino_edac_ram.sv
edac_formal.sv
