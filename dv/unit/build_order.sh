#!/usr/bin/env bash
# ============================================================================
# build_order.sh : run order of a unit's builds and its first failure
# ============================================================================
# Sourced by the unit scripts. FIRST_BUILD names a build that runs ahead of
# the rest, which keep their order. A name that is not among the builds is
# an error, because a mutant row would otherwise take the failing script for
# a kill.

# build_order UNIT NAME... : the indices of the builds in run order
build_order() {
  local unit="$1" index first=""
  shift
  local names=("$@")
  if [[ -z "${FIRST_BUILD:-}" ]]; then
    for index in "${!names[@]}"; do echo "$index"; done
    return 0
  fi
  for index in "${!names[@]}"; do
    if [[ "${names[$index]}" == "$FIRST_BUILD" ]]; then
      first="$index"
      break
    fi
  done
  if [[ -z "$first" ]]; then
    echo "$unit: unknown FIRST_BUILD $FIRST_BUILD (builds: ${names[*]})" >&2
    return 1
  fi
  echo "$first"
  for index in "${!names[@]}"; do
    [[ "$index" != "$first" ]] && echo "$index"
  done
  return 0
}

# first_failure UNIT NAME : one plain line for the first failing build
first_failed=""
first_failure() {
  if [[ -z "$first_failed" ]]; then
    first_failed="$2"
    echo "$1: first failing build $2"
  fi
}
