#!/usr/bin/env bash
set -uo pipefail
work=$1 top=$2 netlist=$3

# eqcheck refuses a path through a symbolic link and inputs in its working folder, so it runs in the real
# folder with every input one folder below.
repo=$(pwd -P)
work=$(realpath -m "$work")
rm -rf "$work"
mkdir -p "$work/in"
cp "$netlist" "$work/in/netlist.v" || exit 1
cp -r "$SYNTH_OUT/stages" "$work/in/stages" || exit 1

defines=()
for name in $SYNTH_DEFINES; do defines+=("-D$name"); done
libs=()
for lib in $SYNTH_LIBS; do libs+=(--lib "$lib"); done
boxes=()
for macro in ${SYNTH_MACROS:-}; do boxes+=(--blackbox "$macro"); done

# REFERENCE
gatesyn ref --top "$top" "${libs[@]}" "${boxes[@]}" --findings "$work/findings.txt" -o "$work/in/reference.v" \
  -I "$repo/rtl" "${defines[@]}" -f "$SYNTH_FILELIST" >"$work/reference.log" 2>&1 || {
  cat "$work/reference.log"
  echo "equiv: the reference of $top was not written" >&2
  exit 1
}

# golden_x free makes the netlist agree with every value that an x of the reference can take. An x that the
# RTL leaves to synthesis (an index past the end of an array, say) needs dont_care instead, which lets any
# value pass there, so the findings that name one are printed and the pass line names the weaker claim.
if grep -q '^stop' "$work/findings.txt"; then
  cat "$work/findings.txt"
  echo "equiv: no reference of $top was written" >&2
  exit 1
fi
golden_x=free
if grep -E -q '^(x|z|undriven|full_case|parallel_case) ' "$work/findings.txt"; then
  golden_x=dont_care
  echo "equiv: the reference of $top holds values left to synthesis, so its x are don't-care:"
  grep -E '^(x|z|undriven|full_case|parallel_case) ' "$work/findings.txt"
fi

# JOB
# A unit without a clock port (lcr_pmp) is compared as logic alone.
clocks="['clk_i']"
if ! grep -E -q '^ *input( \[[0-9:]+\])? clk_i;' "$work/in/reference.v"; then
  clocks="[]"
fi
quoted() { printf "'%s', " "$@" | sed 's/, $//'; }
cat >"$work/job.yaml" <<JOB
input_paths:
  - ['in/reference.v', 'in/reference.v.boxes']
  - ['in/netlist.v', 'in/reference.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$(quoted $SYNTH_LIBS)]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: $clocks
hints: ['in/stages']
budget_wall_s: ${EQUIV_WALL:-3600}
threads: ${SYNTH_THREADS:-2}
report_json: report.json
log_file: eqcheck.log
JOB

# CHECK
# Only exit 0 is a proof. A real difference can also end as 2, no answer.
cd "$work" || exit 1
eqcheck --config job.yaml >run.log 2>&1
status=$?
tail -n 20 run.log
if [ "$status" -ne 0 ]; then
  echo "equiv: $top is not proved equal to its RTL (exit code $status, see $work/run.log)" >&2
  exit 1
fi
echo "equiv: $top proved equal to its RTL"
