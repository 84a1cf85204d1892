# Event writer progress, FIFO_WORDS 2, with AW and W always ready, every
# burst answered in the cycle after its last beat, and a ring of 256
# records that the host empties at once. While the writer holds a record a
# W beat comes within 8 cycles. Bounded: depth 30 from reset, which takes in
# several sizing passes and bursts but not a ring wrap or every fill level
# of the FIFO, so it does not cover the whole state space. The _upset tasks
# prove the same to the same depth with one bit of one copy of the writer's
# own triplicated registers flipped in one cycle of the solver's choice: the
# script cuts the D input of every copy, and the harness drives it with the
# register's load and the flip. Bitwuzla took progress_upset in under half
# the time of Yices (942 s against 2,148 s).
[tasks]
progress
cover
progress_upset
cover_upset

[options]
progress: mode bmc
progress: depth 30
cover: mode cover
cover: depth 30
progress_upset: mode bmc
progress_upset: depth 30
cover_upset: mode cover
cover_upset: depth 30

[engines]
progress: smtbmc yices
cover: smtbmc yices
progress_upset: smtbmc bitwuzla
cover_upset: smtbmc yices

[script]
progress: read_slang -D SYNTHESIS -G FIFO_WORDS=2 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_sp.sv ino_scrub_walker.sv ino_edac_ram.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_event_fifo.sv ino_event_writer.sv writer_formal.sv --top writer_formal
cover: read_slang -D SYNTHESIS -G FIFO_WORDS=2 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_sp.sv ino_scrub_walker.sv ino_edac_ram.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_event_fifo.sv ino_event_writer.sv writer_formal.sv --top writer_formal
progress_upset: read_slang -D SYNTHESIS -G FIFO_WORDS=2 -G UPSET=1 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_sp.sv ino_scrub_walker.sv ino_edac_ram.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_event_fifo.sv ino_event_writer.sv writer_formal.sv --top writer_formal
cover_upset: read_slang -D SYNTHESIS -G FIFO_WORDS=2 -G UPSET=1 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_sp.sv ino_scrub_walker.sv ino_edac_ram.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_event_fifo.sv ino_event_writer.sv writer_formal.sv --top writer_formal
progress_upset: cutpoint w:u_writer.*_reg.u_copy_?.i_d w:u_writer.u_fifo.* %d
cover_upset: cutpoint w:u_writer.*_reg.u_copy_?.i_d w:u_writer.u_fifo.* %d
prep -top writer_formal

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
../../rtl/writer/ino_event_fifo.sv
../../rtl/writer/ino_event_writer.sv
writer_formal.sv
