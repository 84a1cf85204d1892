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

# DET_BANDS LANES PIXELS
default_builds=(
  "8 1 16"
  "8 4 16"
  "12 3 16"
  "16 8 20"
  "64 4 16"
)
full_builds=(
  "${default_builds[@]}"
  "20 3 16"
  "24 8 32"
  "28 1 16"
  "32 4 24"
  "36 3 20"
  "40 8 16"
  "44 1 16"
  "48 4 16"
  "52 3 16"
  "56 8 24"
  "60 4 16"
  "64 8 32"
  "64 1 16"
)

case "$set_name" in
  default) builds=("${default_builds[@]}") ;;
  full)    builds=("${full_builds[@]}") ;;
  *) echo "run.sh: unknown set $set_name" >&2; exit 2 ;;
esac

names=()
for build in "${builds[@]}"; do
  read -r bands lanes pixels <<< "$build"
  names+=("d${bands}_l${lanes}_p${pixels}")
done
order="$(build_order score "${names[@]}")" || exit 2

failed=0
for index in $order; do
  read -r bands lanes pixels <<< "${builds[$index]}"
  name="${names[$index]}"
  echo "=== score engine ${name}"
  if ! SCORE_DET_BANDS="$bands" SCORE_LANES="$lanes" SCORE_PIXELS="$pixels" \
      "$root/tools/run-cocotb.sh" -b "$root/build/score/$name" \
      -t ino_score_engine -f "$here/score.f" -m test_score_engine -p "$here" \
      -G "DET_BANDS=$bands" -G "LANES=$lanes" -G "PIXELS=$pixels" -s "$seed"; then
    failed=$((failed + 1))
    first_failure score "$name"
    [[ -n "${STOP_AT_FAILURE:-}" ]] && break
  fi
done
echo "score engine: ${#builds[@]} builds, ${failed} failed"
[[ "$failed" -eq 0 ]]
