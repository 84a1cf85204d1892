# Event writer progress, FIFO_WORDS 2, with AW and W always ready, every
# burst answered in the cycle after its last beat, and a ring of 256
# records that the host empties at once. While the writer holds a record a
# W beat comes within 8 cycles. Bounded: depth 30 from reset, which takes in
# several sizing passes and bursts but not a ring wrap or every fill level
# of the FIFO, so it does not cover the whole state space.
[tasks]
progress
cover

[options]
progress: mode bmc
progress: depth 30
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -G FIFO_WORDS=2 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_sp.sv ino_scrub_walker.sv ino_edac_ram.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_event_fifo.sv ino_event_writer.sv writer_formal.sv --top writer_formal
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
