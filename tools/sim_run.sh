#!/usr/bin/env bash
set -euo pipefail
filelist=$1 top=$2 seed=$3
shift 3

# A test that asks for a random start state gets the simulator's two-state random option on the LSU.
extra=()
for arg in "$@"; do
  if [ "$arg" = "+random_init" ]; then
    extra+=(--two-state="random:$seed" --two-state-module lcr_lsu)
  fi
done

# One thread each, because the test runner already fills every core.
exec poppy sim --threads 1 +incdir+rtl -f "$filelist" --top "$top" --seed "$seed" "${extra[@]}" "$@"
