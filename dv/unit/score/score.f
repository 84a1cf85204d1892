../../../rtl/pkg/ino_pkg.sv
../../../rtl/prim/ino_mul.sv
../../../rtl/score/ino_score_pkg.sv
../../../rtl/score/ino_score_mf.sv
../../../rtl/score/ino_score_lane.sv
../../../rtl/score/ino_score_engine.sv
