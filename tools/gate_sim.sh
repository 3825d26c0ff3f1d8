#!/usr/bin/env bash
set -euo pipefail
filelist=$1 top=$2 seed=$3 netlist=$4
shift 4

# CELL_MODELS names the standard cell models. Their specify blocks are left out, so the netlist runs on zero
# delays from the four-state start of the simulator, in which every flop and macro row is unknown.
cells=()
for model in ${CELL_MODELS:?CELL_MODELS must name the cell models}; do cells+=("$model"); done

exec poppy sim --threads 1 -nospecify +incdir+rtl -f "$filelist" "${cells[@]}" "$netlist" --top "$top" \
  --seed "$seed" "$@"
