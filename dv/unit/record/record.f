../../../rtl/pkg/ino_pkg.sv
../../../rtl/prim/ino_tmr_copy.sv
../../../rtl/prim/ino_tmr_reg.sv
../../../rtl/record/ino_fp32_conv.sv
../../../rtl/record/ino_mf_target.sv
../../../rtl/record/ino_record_former.sv
