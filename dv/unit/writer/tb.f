// ============================================================================
// tb.f : event writer unit testbench sources
// ============================================================================
${INO_ROOT}/rtl/pkg/ino_pkg.sv
${INO_ROOT}/rtl/prim/ino_secded_pkg.sv
${INO_ROOT}/rtl/prim/ino_ram_pkg.sv
${INO_ROOT}/rtl/prim/ino_secded_enc.sv
${INO_ROOT}/rtl/prim/ino_secded_dec.sv
${INO_ROOT}/rtl/prim/ino_ram_macro.sv
${INO_ROOT}/rtl/prim/ino_ram_sp.sv
${INO_ROOT}/rtl/prim/ino_edac_ram.sv
${INO_ROOT}/rtl/prim/ino_tmr_copy.sv
${INO_ROOT}/rtl/prim/ino_tmr_reg.sv
${INO_ROOT}/rtl/writer/ino_event_fifo.sv
${INO_ROOT}/rtl/writer/ino_event_writer.sv
${INO_ROOT}/dv/unit/writer/tb_ino_event_writer.sv
