#!/usr/bin/env bash
set -uo pipefail
log=$1 top=$2 filelist=$3
shift 3
defines=()
for name in "$@"; do defines+=("-D$name"); done

# Every clock gate wrapper named in CLOCK_GATES stays a black box, because its latch is intended.
blackboxes=()
for module in ${CLOCK_GATES:-}; do blackboxes+=(--blackbox "$module"); done

mkdir -p "$(dirname "$log")"
gatesyn lint --top "$top" --rules chip --no-latches --portable "${blackboxes[@]}" \
  +incdir+rtl "${defines[@]}" -f "$filelist" >"$log" 2>&1
status=$?
cat "$log"

# Exit 1 is a finding in the design, 2 and more mean the check did not run.
if [ "$status" -ne 0 ]; then
  echo "elab: failed with exit code $status (see $log)" >&2
  exit 1
fi
if grep -q '^Warning:' "$log"; then
  echo "elab: warnings count as failures (see $log)" >&2
  exit 1
fi
