#!/usr/bin/env bash
# ============================================================================
# elab-check.sh : gatesyn lint with every warning fatal
# ============================================================================
# Usage: elab-check.sh GATESYN_LINT_ARGS...
# Runs gatesyn lint and passes only when it exits 0, prints its version
# header, and every other line is a note. A warning, an error or a line of
# any other form fails the check, so an out-of-range read (SV-276) or a new
# class of finding breaks the build instead of scrolling past.
set -uo pipefail

log="$(mktemp)"
trap 'rm -f "$log"' EXIT

gatesyn lint "$@" >"$log" 2>&1
status=$?
cat "$log"

header=0; notes=0; warnings=0; errors=0; unparsed=0
declare -A codes=()
while IFS= read -r line || [[ -n "$line" ]]; do
  if [[ "$line" =~ ^generated-by:\ gatesyn\  ]]; then
    header=1
  elif [[ "$line" =~ ^Note:\ \[[A-Z]+-[0-9]+\]\  ]]; then
    notes=$((notes + 1))
  elif [[ "$line" =~ ^Warning:\ \[([A-Z]+-[0-9]+)\] ]]; then
    warnings=$((warnings + 1))
    codes["${BASH_REMATCH[1]}"]=$(( ${codes["${BASH_REMATCH[1]}"]:-0} + 1 ))
  elif [[ "$line" =~ ^Warning: ]]; then
    warnings=$((warnings + 1))
    codes[uncoded]=$(( ${codes[uncoded]:-0} + 1 ))
  elif [[ "$line" =~ ^ERROR: ]]; then
    errors=$((errors + 1))
  elif [[ -z "${line//[[:space:]]/}" ]]; then
    :
  else
    unparsed=$((unparsed + 1))
    echo "elab-check: unparsed line: $line" >&2
  fi
done <"$log"

summary=""
for code in $(printf '%s\n' "${!codes[@]}" | sort); do
  summary+=" $code x${codes[$code]}"
done

fail=0
if ((status != 0)); then
  echo "elab-check: gatesyn lint exited $status" >&2; fail=1
fi
if ((header == 0)); then
  echo "elab-check: no version header, the tool did not run to its report" >&2; fail=1
fi
if ((warnings > 0)); then
  echo "elab-check: $warnings warning(s):$summary" >&2; fail=1
fi
if ((errors > 0)); then
  echo "elab-check: $errors error(s)" >&2; fail=1
fi
if ((unparsed > 0)); then
  echo "elab-check: $unparsed line(s) of unknown form" >&2; fail=1
fi
if ((fail != 0)); then
  exit 1
fi
echo "elab-check: passed, 0 warnings, $notes note(s)"
