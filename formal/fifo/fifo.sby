# Record FIFO, FIFO_WORDS 4. Order, loss, duplication and drops: unbounded,
# k-induction of depth 3. Progress: a record is offered within 5 cycles of
# the FIFO holding one, and with a reader that pops every valid record there
# are at most 4 cycles in a row without a pop while the FIFO holds a record.
# Both unbounded, k-induction of depth 10. The cover run shows the tagged record
# leaving and a dropped push. The _upset tasks prove the same with one bit of
# one copy of a triplicated register flipped in one cycle of the solver's
# choice: the script cuts the D input of every copy, and the harness drives
# it with the register's load and the flip.
[tasks]
order
offer
progress
cover
order_upset
offer_upset
progress_upset
cover_upset

[options]
order: mode prove
order: depth 3
offer: mode prove
offer: depth 10
progress: mode prove
progress: depth 10
cover: mode cover
cover: depth 24
order_upset: mode prove
order_upset: depth 3
offer_upset: mode prove
offer_upset: depth 10
progress_upset: mode prove
progress_upset: depth 10
cover_upset: mode cover
cover_upset: depth 24

[engines]
smtbmc yices

[script]
order: read_slang -D SYNTHESIS -G FIFO_WORDS=4 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_sp.sv ino_scrub_walker.sv ino_edac_ram.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_event_fifo.sv fifo_formal.sv --top fifo_formal
offer: read_slang -D SYNTHESIS -G FIFO_WORDS=4 -G OFFER=1 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_sp.sv ino_scrub_walker.sv ino_edac_ram.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_event_fifo.sv fifo_formal.sv --top fifo_formal
cover: read_slang -D SYNTHESIS -G FIFO_WORDS=4 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_sp.sv ino_scrub_walker.sv ino_edac_ram.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_event_fifo.sv fifo_formal.sv --top fifo_formal
progress: read_slang -D SYNTHESIS -G FIFO_WORDS=4 -G DRAIN=1 -G STALL=5 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_sp.sv ino_scrub_walker.sv ino_edac_ram.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_event_fifo.sv fifo_formal.sv --top fifo_formal
order_upset: read_slang -D SYNTHESIS -G FIFO_WORDS=4 -G UPSET=1 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_sp.sv ino_scrub_walker.sv ino_edac_ram.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_event_fifo.sv fifo_formal.sv --top fifo_formal
offer_upset: read_slang -D SYNTHESIS -G FIFO_WORDS=4 -G OFFER=1 -G UPSET=1 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_sp.sv ino_scrub_walker.sv ino_edac_ram.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_event_fifo.sv fifo_formal.sv --top fifo_formal
progress_upset: read_slang -D SYNTHESIS -G FIFO_WORDS=4 -G DRAIN=1 -G STALL=5 -G UPSET=1 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_sp.sv ino_scrub_walker.sv ino_edac_ram.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_event_fifo.sv fifo_formal.sv --top fifo_formal
cover_upset: read_slang -D SYNTHESIS -G FIFO_WORDS=4 -G UPSET=1 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_sp.sv ino_scrub_walker.sv ino_edac_ram.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_event_fifo.sv fifo_formal.sv --top fifo_formal
order_upset: cutpoint w:u_fifo.u_lo_valid_reg.u_copy_?.i_d w:u_fifo.u_wr_ptr_reg.u_copy_?.i_d w:u_fifo.u_rd_ptr_reg.u_copy_?.i_d w:u_fifo.u_ram_words_reg.u_copy_?.i_d w:u_fifo.u_ram_flags_reg.u_copy_?.i_d w:u_fifo.u_read_reg.u_copy_?.i_d w:u_fifo.u_out_wr_reg.u_copy_?.i_d w:u_fifo.u_out_rd_reg.u_copy_?.i_d w:u_fifo.u_out_count_reg.u_copy_?.i_d w:u_fifo.u_out_bad_reg.u_copy_?.i_d
offer_upset: cutpoint w:u_fifo.u_lo_valid_reg.u_copy_?.i_d w:u_fifo.u_wr_ptr_reg.u_copy_?.i_d w:u_fifo.u_rd_ptr_reg.u_copy_?.i_d w:u_fifo.u_ram_words_reg.u_copy_?.i_d w:u_fifo.u_ram_flags_reg.u_copy_?.i_d w:u_fifo.u_read_reg.u_copy_?.i_d w:u_fifo.u_out_wr_reg.u_copy_?.i_d w:u_fifo.u_out_rd_reg.u_copy_?.i_d w:u_fifo.u_out_count_reg.u_copy_?.i_d w:u_fifo.u_out_bad_reg.u_copy_?.i_d
progress_upset: cutpoint w:u_fifo.u_lo_valid_reg.u_copy_?.i_d w:u_fifo.u_wr_ptr_reg.u_copy_?.i_d w:u_fifo.u_rd_ptr_reg.u_copy_?.i_d w:u_fifo.u_ram_words_reg.u_copy_?.i_d w:u_fifo.u_ram_flags_reg.u_copy_?.i_d w:u_fifo.u_read_reg.u_copy_?.i_d w:u_fifo.u_out_wr_reg.u_copy_?.i_d w:u_fifo.u_out_rd_reg.u_copy_?.i_d w:u_fifo.u_out_count_reg.u_copy_?.i_d w:u_fifo.u_out_bad_reg.u_copy_?.i_d
cover_upset: cutpoint w:u_fifo.u_lo_valid_reg.u_copy_?.i_d w:u_fifo.u_wr_ptr_reg.u_copy_?.i_d w:u_fifo.u_rd_ptr_reg.u_copy_?.i_d w:u_fifo.u_ram_words_reg.u_copy_?.i_d w:u_fifo.u_ram_flags_reg.u_copy_?.i_d w:u_fifo.u_read_reg.u_copy_?.i_d w:u_fifo.u_out_wr_reg.u_copy_?.i_d w:u_fifo.u_out_rd_reg.u_copy_?.i_d w:u_fifo.u_out_count_reg.u_copy_?.i_d w:u_fifo.u_out_bad_reg.u_copy_?.i_d
prep -top fifo_formal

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
fifo_formal.sv
