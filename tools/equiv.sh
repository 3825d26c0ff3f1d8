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

# golden_x free makes the netlist agree with every value that an x of the reference can take, and is never
# relaxed. An x that the RTL leaves to synthesis therefore fails the proof, so the findings that name one are
# printed to point at the RTL.
if grep -q '^stop' "$work/findings.txt"; then
  cat "$work/findings.txt"
  echo "equiv: no reference of $top was written" >&2
  exit 1
fi
if grep -E -q '^(x|z|undriven|full_case|parallel_case) ' "$work/findings.txt"; then
  echo "equiv: the reference of $top holds values left to synthesis:"
  grep -E '^(x|z|undriven|full_case|parallel_case) ' "$work/findings.txt"
fi

# JOB
# A unit without a clock port (lcr_pmp) is compared as logic alone.
clocks="['clk_i']"
if ! grep -E -q '^ *input( \[[0-9:]+\])? clk_i;' "$work/in/reference.v"; then
  clocks="[]"
fi
quoted() { printf "'%s', " "$@" | sed 's/, $//'; }
write_job() {
  cat >"$work/$1" <<JOB
input_paths:
  - ['in/reference.v', 'in/reference.v.boxes']
  - ['in/$2', 'in/reference.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$(quoted $SYNTH_LIBS)]
mode: replace
golden_x: free
coarse_cells: true
clock: $clocks
hints: ['in/stages']
budget_wall_s: ${EQUIV_WALL:-3600}
threads: ${SYNTH_THREADS:-2}
report_json: $3.json
log_file: $3.log
JOB
}

# CHECK
# Only exit 0 is a proof. A real difference can also end as 2, no answer.
write_job job.yaml netlist.v eqcheck
cd "$work" || exit 1
eqcheck --config job.yaml >run.log 2>&1
status=$?
tail -n 20 run.log
if [ "$status" -ne 0 ]; then
  echo "equiv: $top is not proved equal to its RTL (exit code $status, see $work/run.log)" >&2
  exit 1
fi
echo "equiv: $top proved equal to its RTL"

# ONE CHANGED CELL
# A copy of the netlist with one AND2 turned into an OR2 must be refused (exit 1). A change can fall on logic
# that nothing observes, and eqcheck can end a copy with no answer (exit 2, no relation found between the
# registers, seen on one routed block), so up to three cells are tried in turn, and only a refusal passes.
[ "${EQUIV_PLANT:-1}" = 1 ] || exit 0
for nth in 1 2 3; do
  awk -v nth="$nth" '/^ *AND2x2_ASAP7_75t_R / && ++seen == nth { sub(/AND2x2_ASAP7_75t_R/, "OR2x2_ASAP7_75t_R") } 1' \
    in/netlist.v >in/planted.v
  if cmp -s in/netlist.v in/planted.v; then
    echo "equiv: the netlist of $top has no AND2x2 cell number $nth to change" >&2
    exit 1
  fi
  write_job planted.yaml planted.v planted
  eqcheck --config planted.yaml >planted_run.log 2>&1
  status=$?
  if [ "$status" -eq 1 ]; then
    echo "equiv: a copy with AND2x2 cell number $nth turned into OR2x2 was refused"
    exit 0
  fi
  if [ "$status" -eq 2 ]; then
    cp planted_run.log "planted_run_$nth.log"
    echo "equiv: the copy with AND2x2 cell number $nth turned into OR2x2 got no answer (see $work/planted_run_$nth.log)"
    continue
  fi
  if [ "$status" -ne 0 ]; then
    echo "equiv: the changed copy could not be checked (exit code $status, see $work/planted_run.log)" >&2
    exit 1
  fi
  echo "equiv: AND2x2 cell number $nth turned into OR2x2 changed nothing that is seen"
done
echo "equiv: no changed copy of $top was refused" >&2
exit 1
