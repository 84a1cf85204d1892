// ============================================================================
// tb.f : register file unit testbench sources
// ============================================================================
${INO_ROOT}/rtl/pkg/ino_pkg.sv
${INO_ROOT}/rtl/prim/ino_secded_pkg.sv
${INO_ROOT}/rtl/prim/ino_ram_pkg.sv
${INO_ROOT}/rtl/factor/ino_factor_pkg.sv
${INO_ROOT}/rtl/regs/ino_regs_pkg.sv
${INO_ROOT}/rtl/prim/ino_secded_enc.sv
${INO_ROOT}/rtl/prim/ino_secded_dec.sv
${INO_ROOT}/rtl/prim/ino_ram_macro.sv
${INO_ROOT}/rtl/prim/ino_ram_sp.sv
${INO_ROOT}/rtl/prim/ino_edac_ram.sv
${INO_ROOT}/rtl/prim/ino_tmr_copy.sv
${INO_ROOT}/rtl/prim/ino_tmr_reg.sv
${INO_ROOT}/rtl/regs/ino_regs_decode.sv
${INO_ROOT}/rtl/regs/ino_regs_window.sv
${INO_ROOT}/rtl/regs/ino_regs_config.sv
${INO_ROOT}/rtl/regs/ino_regs_mf_status.sv
${INO_ROOT}/rtl/regs/ino_regs_status.sv
${INO_ROOT}/rtl/regs/ino_regs.sv
${INO_ROOT}/dv/unit/regs/tb_ino_regs.sv
