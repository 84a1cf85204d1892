#!/usr/bin/env bash
# ============================================================================
# run.sh : score engine unit regression
# ============================================================================
# Usage: run.sh [default|full] [SEED]
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
set_name="${1:-default}"
seed="${2:-1}"
source "$here/../build_order.sh"

# DET_BANDS LANES PIXELS TARGETS
default_builds=(
  "8 1 16 0"
  "8 4 16 0"
  "12 3 16 0"
  "16 8 20 0"
  "64 4 16 0"
  "8 1 16 8"
  "8 4 16 1"
  "12 3 16 4"
  "12 7 28 8"
  "16 8 20 8"
  "64 4 16 4"
)
full_builds=(
  "${default_builds[@]}"
  "20 3 16 0"
  "24 8 32 0"
  "28 1 16 0"
  "32 4 24 0"
  "36 3 20 0"
  "40 8 16 0"
  "44 1 16 0"
  "48 4 16 0"
  "52 3 16 0"
  "56 8 24 0"
  "60 4 16 0"
  "64 8 32 0"
  "64 1 16 0"
  "20 3 16 2"
  "32 4 24 8"
  "64 8 32 8"
  "64 1 16 1"
)

case "$set_name" in
  default) builds=("${default_builds[@]}") ;;
  full)    builds=("${full_builds[@]}") ;;
  *) echo "run.sh: unknown set $set_name" >&2; exit 2 ;;
esac

names=()
for build in "${builds[@]}"; do
  read -r bands lanes pixels targets <<< "$build"
  name="d${bands}_l${lanes}_p${pixels}"
  [[ "$targets" -gt 0 ]] && name="${name}_t${targets}"
  names+=("$name")
done
order="$(build_order score "${names[@]}")" || exit 2

failed=0
for index in $order; do
  read -r bands lanes pixels targets <<< "${builds[$index]}"
  name="${names[$index]}"
  echo "=== score engine ${name}"
  if ! SCORE_DET_BANDS="$bands" SCORE_LANES="$lanes" SCORE_PIXELS="$pixels" \
      SCORE_TARGETS="$targets" \
      "$root/tools/run-cocotb.sh" -b "${SCORE_BUILD:-$root/build/score}/$name" \
      -t ino_score_engine -f "$here/score.f" -m test_score_engine -p "$here" \
      -G "DET_BANDS=$bands" -G "LANES=$lanes" -G "PIXELS=$pixels" \
      -G "TARGETS=$targets" -s "$seed"; then
    failed=$((failed + 1))
    first_failure score "$name"
    [[ -n "${STOP_AT_FAILURE:-}" ]] && break
  fi
done
echo "score engine: ${#builds[@]} builds, ${failed} failed"
[[ "$failed" -eq 0 ]]
