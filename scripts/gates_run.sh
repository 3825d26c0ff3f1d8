#!/usr/bin/env bash
set -uo pipefail
list=$1 netlist=$2 out=$3

if [ ! -s "$netlist" ]; then
  echo "gates: no netlist at $netlist (make synth writes it)" >&2
  exit 1
fi
rm -rf "$out"
mkdir -p "$out"

# Each row of the list runs on the netlist: NAME FILELIST TOP SEED [PLUSARGS...]
status=0
runs=0
while read -r name filelist top seed plusargs; do
  case "$name" in '' | '#'*) continue ;; esac
  runs=$((runs + 1))
  start=$SECONDS
  # shellcheck disable=SC2086
  timeout -k 10 "${GATE_TIMEOUT:-3600}" "$GATE_SIM" "$filelist" "$top" "$seed" "$netlist" $plusargs \
    >"$out/$name.log" 2>&1
  code=$?
  seconds=$((SECONDS - start))
  if [ "$code" -eq 0 ] && grep -q '^TEST PASSED' "$out/$name.log"; then
    echo "gates: PASS $name ($seconds s)"
  else
    echo "gates: FAIL $name ($seconds s, exit code $code, see $out/$name.log)"
    grep -m 10 -E 'ERROR|Error|TEST FAILED' "$out/$name.log"
    status=1
  fi
done <"$list"

if [ "$runs" -eq 0 ]; then
  echo "gates: $list names no run" >&2
  exit 1
fi
exit $status
