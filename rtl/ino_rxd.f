pkg/ino_pkg.sv
prim/ino_secded_pkg.sv
prim/ino_ram_pkg.sv
ingest/ino_ingest_pkg.sv
score/ino_score_pkg.sv
factor/ino_factor_pkg.sv
regs/ino_regs_pkg.sv
prim/ino_secded_enc.sv
prim/ino_secded_dec.sv
prim/ino_ram_macro.sv
prim/ino_ram_sp.sv
prim/ino_scrub_walker.sv
prim/ino_edac_ram.sv
prim/ino_tmr_copy.sv
prim/ino_tmr_reg.sv
prim/ino_mul.sv
prim/ino_error_log.sv
ingest/ino_table_ram.sv
ingest/ino_row_accum.sv
ingest/ino_ingest.sv
transposer/ino_transposer.sv
seq/ino_seq_segments.sv
seq/ino_sequencer.sv
coef/ino_coef_seg.sv
coef/ino_coef_bank.sv
sig/ino_sig_table.sv
score/ino_score_mf.sv
score/ino_score_lane.sv
score/ino_score_engine.sv
record/ino_fp32_conv.sv
record/ino_mf_target.sv
record/ino_record_former.sv
stats/ino_scatter_lane.sv
stats/ino_scatter_accum.sv
stats/ino_stat_ring_table.sv
stats/ino_stat_ring_window.sv
stats/ino_stat_ring_host.sv
stats/ino_stat_ring.sv
writer/ino_event_fifo.sv
writer/ino_event_writer.sv
regs/ino_regs_decode.sv
regs/ino_regs_window.sv
regs/ino_regs_config.sv
regs/ino_regs_mf_status.sv
regs/ino_regs_status.sv
regs/ino_regs.sv
factor/ino_factor_mul.sv
factor/ino_factor_seed.sv
factor/ino_factor_form_ctl.sv
factor/ino_factor_form_diff.sv
factor/ino_factor_form_scale.sv
factor/ino_factor_form_mean.sv
factor/ino_factor_form.sv
factor/ino_factor_chol_walk.sv
factor/ino_factor_chol_sum.sv
factor/ino_factor_chol_recip.sv
factor/ino_factor_chol.sv
factor/ino_factor_inv_slots.sv
factor/ino_factor_inv_prod.sv
factor/ino_factor_inv.sv
factor/ino_factor_out.sv
factor/ino_factor_engine.sv
top/ino_rxd_top.sv
