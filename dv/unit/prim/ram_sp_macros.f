fakeram7_models.sv
../../../rtl/prim/ino_ram_macro.sv
-F ram_sp.f
