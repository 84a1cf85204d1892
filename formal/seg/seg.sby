# Segmented statistics on the free-running sequencer schedule, unbounded by
# k-induction of depth 12. The sequencer harness sets the ingest's rules on
# accepted lines, with the mode, restarts and segment restarts free, and its
# schedule properties hold here too. Tasks chain2 and chain3 prove that every
# segment's last slot of a block writes the final entry of the pair, that the
# block ends in that entry and that the scatter never reads and writes one
# entry in a cycle. Tasks ring2 and ring3 add the ring, with window reads and
# host requests free, and prove that no entry RAM takes two accesses in one
# cycle. The builds are DET_BANDS 8 and LANES 4 with PIXELS / BLOCK_LINES /
# SEGMENTS of 12 / 2 / 2 (2 + 1 slots) and 16 / 3 / 3 (2 + 1 + 1 slots).
# Lane products and entry RAM read data are cut, because no property depends
# on them, and the SRAM macros are black boxes.
#
# Tasks coef2 and coef3 prove that no W or mu RAM of the coefficient banks
# takes two of a score or feed read, a run write and a host write in one
# cycle, with the bank's own checks, for PIXELS / SEGMENTS of 12 / 2 and
# 16 / 3. The schedule, the engine and the host are free within the rules
# that the harness states. The outputs of the RAM wrappers are cut, so read
# data and error reports are free.
[tasks]
chain2
chain3
ring2
ring3
coef2
coef3

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
chain2: read_slang -D SYNTHESIS -G PIXELS=12 -G BLOCK_LINES=2 -G SEGMENTS=2 ino_pkg.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_mul.sv ino_seq_segments.sv ino_sequencer.sv ino_scatter_lane.sv ino_scatter_accum.sv sequencer_formal.sv scatter_formal.sv --top scatter_formal
chain3: read_slang -D SYNTHESIS -G PIXELS=16 -G BLOCK_LINES=3 -G SEGMENTS=3 ino_pkg.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_mul.sv ino_seq_segments.sv ino_sequencer.sv ino_scatter_lane.sv ino_scatter_accum.sv sequencer_formal.sv scatter_formal.sv --top scatter_formal
ring2: read_slang -D SYNTHESIS -G PIXELS=12 -G BLOCK_LINES=2 -G SEGMENTS=2 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_macro.sv ino_ram_sp.sv ino_scrub_walker.sv ino_edac_ram.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_mul.sv ino_seq_segments.sv ino_sequencer.sv ino_scatter_lane.sv ino_scatter_accum.sv ino_stat_ring_table.sv ino_stat_ring_window.sv ino_stat_ring_host.sv ino_stat_ring.sv sequencer_formal.sv scatter_formal.sv tb_stats.sv ring_formal.sv macro_stubs.sv --top ring_formal
ring3: read_slang -D SYNTHESIS -G PIXELS=16 -G BLOCK_LINES=3 -G SEGMENTS=3 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_macro.sv ino_ram_sp.sv ino_scrub_walker.sv ino_edac_ram.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_mul.sv ino_seq_segments.sv ino_sequencer.sv ino_scatter_lane.sv ino_scatter_accum.sv ino_stat_ring_table.sv ino_stat_ring_window.sv ino_stat_ring_host.sv ino_stat_ring.sv sequencer_formal.sv scatter_formal.sv tb_stats.sv ring_formal.sv macro_stubs.sv --top ring_formal
chain2: cutpoint w:u_scatter.lane_prod
chain3: cutpoint w:u_scatter.lane_prod
coef2: read_slang -D SYNTHESIS -G PIXELS=12 -G SEGMENTS=2 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_macro.sv ino_ram_sp.sv ino_scrub_walker.sv ino_edac_ram.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_coef_seg.sv ino_coef_bank.sv coef_formal.sv macro_stubs.sv --top coef_formal
coef3: read_slang -D SYNTHESIS -G PIXELS=16 -G SEGMENTS=3 ino_pkg.sv ino_secded_pkg.sv ino_secded_enc.sv ino_secded_dec.sv ino_ram_pkg.sv ino_ram_macro.sv ino_ram_sp.sv ino_scrub_walker.sv ino_edac_ram.sv ino_tmr_copy.sv ino_tmr_reg.sv ino_coef_seg.sv ino_coef_bank.sv coef_formal.sv macro_stubs.sv --top coef_formal
ring2: cutpoint -blackbox
ring3: cutpoint -blackbox
coef2: cutpoint -blackbox
coef3: cutpoint -blackbox
coef2: cutpoint w:u_bank.g_seg*.u_seg.g_bank*.u_*_ram.o_*
coef3: cutpoint w:u_bank.g_seg*.u_seg.g_bank*.u_*_ram.o_*
ring2: cutpoint w:u_source.u_scatter.lane_prod w:u_bench.g_ring.u_ring.g_entry*.u_entry_ram.ram_rdata
ring3: cutpoint w:u_source.u_scatter.lane_prod w:u_bench.g_ring.u_ring.g_entry*.u_entry_ram.ram_rdata
chain2: prep -top scatter_formal
chain3: prep -top scatter_formal
ring2: prep -top ring_formal
ring3: prep -top ring_formal
coef2: prep -top coef_formal
coef3: prep -top coef_formal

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
../../rtl/prim/ino_mul.sv
../../rtl/seq/ino_seq_segments.sv
../../rtl/seq/ino_sequencer.sv
../../rtl/stats/ino_scatter_lane.sv
../../rtl/stats/ino_scatter_accum.sv
../../rtl/stats/ino_stat_ring_table.sv
../../rtl/stats/ino_stat_ring_window.sv
../../rtl/stats/ino_stat_ring_host.sv
../../rtl/stats/ino_stat_ring.sv
../../rtl/coef/ino_coef_seg.sv
../../rtl/coef/ino_coef_bank.sv
../seq/sequencer_formal.sv
scatter_formal.sv
../../dv/unit/stats/tb_stats.sv
ring_formal.sv
coef_formal.sv
macro_stubs.sv
