-F ../../rtl/ino_rxd.f
ino_rxd_tb.sv
