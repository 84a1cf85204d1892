../../../rtl/pkg/ino_pkg.sv
../../../rtl/prim/ino_secded_pkg.sv
../../../rtl/prim/ino_ram_pkg.sv
../../../rtl/factor/ino_factor_pkg.sv
../../../rtl/prim/ino_secded_enc.sv
../../../rtl/prim/ino_secded_dec.sv
../../../rtl/prim/ino_ram_macro.sv
../../../rtl/prim/ino_ram_sp.sv
../../../rtl/prim/ino_scrub_walker.sv
../../../rtl/prim/ino_edac_ram.sv
../../../rtl/prim/ino_tmr_copy.sv
../../../rtl/prim/ino_tmr_reg.sv
../../../rtl/prim/ino_mul.sv
../../../rtl/factor/ino_factor_mul.sv
../../../rtl/factor/ino_factor_seed.sv
../../../rtl/factor/ino_factor_form_ctl.sv
../../../rtl/factor/ino_factor_form_diff.sv
../../../rtl/factor/ino_factor_form_scale.sv
../../../rtl/factor/ino_factor_form_mean.sv
../../../rtl/factor/ino_factor_form.sv
../../../rtl/factor/ino_factor_chol_walk.sv
../../../rtl/factor/ino_factor_chol_sum.sv
../../../rtl/factor/ino_factor_chol_recip.sv
../../../rtl/factor/ino_factor_chol.sv
../../../rtl/factor/ino_factor_inv_slots.sv
../../../rtl/factor/ino_factor_inv_prod.sv
../../../rtl/factor/ino_factor_inv.sv
../../../rtl/factor/ino_factor_out.sv
../../../rtl/factor/ino_factor_engine.sv
