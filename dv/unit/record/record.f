../../../rtl/pkg/ino_pkg.sv
../../../rtl/record/ino_fp32_conv.sv
../../../rtl/record/ino_record_former.sv
