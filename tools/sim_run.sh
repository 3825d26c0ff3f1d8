#!/usr/bin/env bash
set -euo pipefail
filelist=$1 top=$2 seed=$3
shift 3

# One thread each, because the test runner already fills every core.
exec poppy sim --threads 1 +incdir+rtl -f "$filelist" --top "$top" --seed "$seed" "$@"
