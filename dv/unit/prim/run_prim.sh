#!/usr/bin/env bash
# ============================================================================
# run_prim.sh : every primitive regression, one line per configuration
# ============================================================================
# Usage: run_prim.sh [BUILD_DIR]   (default build/prim under the repository)
set -uo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
build="${1:-$root/build/prim}"
source "$here/../run_lib.sh"

# SECDED codec
for width in 4 10 32 68 76 96 128 192 256; do
  run "secded_$width" tb_secded secded.f test_secded -G DATA_W="$width"
done

# SECDED RAM wrapper
run edac_sweep ino_edac_ram edac_ram.f test_edac_ram \
  -G WORDS=64 -G DATA_W=32 -G WRITE_BACK=1 -G SWEEP=1 -G INST=5
run edac_no_writeback ino_edac_ram edac_ram.f test_edac_ram \
  -G WORDS=64 -G DATA_W=32 -G WRITE_BACK=0 -G SWEEP=0 -G INST=2
run edac_split ino_edac_ram edac_ram.f test_edac_ram \
  -G WORDS=32 -G DATA_W=256 -G WRITE_BACK=1 -G SWEEP=1 -G SPLIT=2
run edac_ring_word ino_edac_ram edac_ram.f test_edac_ram \
  -G WORDS=40 -G DATA_W=192 -G WRITE_BACK=1 -G SWEEP=1
run edac_macros ino_edac_ram edac_ram_macros.f test_edac_ram,test_edac_copy_control \
  -D SYNTHESIS -G WORDS=536 -G DATA_W=192 -G SWEEP=0 -e 'clean_latency|copy_upsets'

# Upsets in all three copies must be seen. The TMR register's assertions
# stop a run at such an upset, so this run and the macro run leave them out.
run edac_copy_control ino_edac_ram edac_ram.f test_edac_copy_control \
  -D SYNTHESIS -G WORDS=64 -G DATA_W=32 -G WRITE_BACK=1 -G SWEEP=1 -G INST=5

# RAM wrapper, model and macro tiling
for shape in "536 201" "256 84" "4160 39" "64 39"; do
  read -r words width <<< "$shape"
  run "ram_${words}x$width" ino_ram_sp ram_sp.f test_ram_sp -G WORDS="$words" -G WIDTH="$width"
  run "ram_${words}x${width}_macros" ino_ram_sp ram_sp_macros.f test_ram_sp -D SYNTHESIS \
    -G WORDS="$words" -G WIDTH="$width"
done

# TMR register, multiplier, error log
run tmr_reg ino_tmr_reg tmr_reg.f test_tmr_reg -G WIDTH=12 -G RESET_VALUE=2741
for shape in "25 25 1" "25 25 0" "16 16 1" "16 16 0" "16 25 1"; do
  read -r a b s <<< "$shape"
  run "mul_${a}x${b}_s$s" ino_mul mul.f test_mul -G A_W="$a" -G B_W="$b" -G SIGNED="$s"
done
run mul_25x25_s1_lat2 ino_mul mul.f test_mul -G A_W=25 -G B_W=25 -G SIGNED=1 -G LATENCY=2
run mul_25x25_s1_lat3 ino_mul mul.f test_mul -G A_W=25 -G B_W=25 -G SIGNED=1 -G LATENCY=3
run mul_3x2_s1 ino_mul mul.f test_mul -G A_W=3 -G B_W=2 -G SIGNED=1
run error_log_12 ino_error_log error_log.f test_error_log -G N_SRC=12
run error_log_40 ino_error_log error_log.f test_error_log -G N_SRC=40

finish
