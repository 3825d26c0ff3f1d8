#!/usr/bin/env bash
set -uo pipefail
jobs=${JOBS:-$(nproc)}
export TEST_TIMEOUT=${TEST_TIMEOUT:-600} BUILD_TIMEOUT=${BUILD_TIMEOUT:-3600}

# One Verilator model serves every test with the same file list and top.
model_dir() {
  echo "$OUT/verilator/models/$2-$(printf '%s' "$1" | md5sum | cut -c1-8)"
}

# Runs the Verilator front end into DIR/obj: DIR TOP SOURCES...
# Every model counts line coverage and the cover properties, so that each Verilator run of a test also leaves
# its coverage data for make coverage.
# Functions and tasks are kept out of line. Inlined, the testbench's test tasks grew into single C++ functions
# of up to 38 MB, which took five times the front end's time and over three minutes each to compile. A task
# that touches variables of its module then warns IMPURE. Every test kept its verdict.
# The slow path is built at -O0 and the evaluation loop at -O1.
verilate() {
  local dir=$1 top=$2
  shift 2
  timeout -k 10 "$BUILD_TIMEOUT" verilator --cc --exe --main --assert --timing -Wno-fatal \
    --coverage-line --coverage-user -fno-inline-funcs -Wno-IMPURE --x-assign unique --x-initial unique \
    --output-split 5000 +incdir+rtl --top-module "$top" "$@" --Mdir "$dir/obj" </dev/null >"$dir/build.log" 2>&1 ||
    return 1
  cat >"$dir/obj/opt.mk" <<'OPTIONS'
OPT_SLOW = -O0
OPT_FAST = -O1
OPT_GLOBAL = -O1
.PHONY: runtime-objects
runtime-objects:
	@echo $(VK_GLOBAL_OBJS)
OPTIONS
}

# ONE JOB
if [ "${1:-}" = --job ]; then
  kind=$2

  # Verilator's runtime library is the same for every model built with the same options, so it is compiled
  # once from an empty module, and each model takes a copy of each object whose compile command matches.
  if [ "$kind" = runtime ]; then
    runtime=$OUT/verilator/runtime
    rm -rf "$runtime"
    mkdir -p "$runtime"
    printf 'module lcr_runtime;\n  initial begin\n    #1;\n    $finish;\n  end\nendmodule\n' >"$runtime/lcr_runtime.sv"
    verilate "$runtime" lcr_runtime "$runtime/lcr_runtime.sv" || exit 0
    objects=$(make -s -C "$runtime/obj" -f Vlcr_runtime.mk -f opt.mk runtime-objects)
    for object in $objects; do
      make -s -n -C "$runtime/obj" -f Vlcr_runtime.mk -f opt.mk "$object" >"$runtime/$object.command"
    done
    # shellcheck disable=SC2086
    make -C "$runtime/obj" -f Vlcr_runtime.mk -f opt.mk $objects </dev/null >>"$runtime/build.log" 2>&1 &&
      touch "$runtime/done"
    exit 0
  fi

  if [ "$kind" = build ]; then
    model=$(model_dir "$3" "$4")
    mkdir -p "$model"
    rm -f "$model/built" "$model/finished" "$model/seconds"
    start=$SECONDS
    if verilate "$model" "$4" -f "$3"; then
      make_model=(make -C "$model/obj" -f "V$4.mk" -f opt.mk)

      # A model under 4 MB of C++ compiles as one file, which saves its two precompiled headers.
      if [ "$(cat "$model/obj"/*.cpp | wc -c)" -lt 4000000 ]; then
        make_model+=(VM_PARALLEL_BUILDS=0)
      fi

      runtime=$OUT/verilator/runtime
      if [ -f "$runtime/done" ]; then
        for object in $("${make_model[@]}" -s runtime-objects); do
          if [ -f "$runtime/obj/$object" ] &&
            [ "$("${make_model[@]}" -s -n "$object")" = "$(cat "$runtime/$object.command")" ]; then
            cp "$runtime/obj/$object" "$model/obj/$object"
          fi
        done
      fi

      front_end=$((SECONDS - start))
      remaining=$((BUILD_TIMEOUT - front_end))
      if [ $remaining -gt 0 ] && timeout -k 10 "$remaining" "${make_model[@]}" ${BUILD_JOBS:+-j "$BUILD_JOBS"} \
        </dev/null >>"$model/build.log" 2>&1; then
        touch "$model/built"
      fi
      echo "build $4 ($3): front end $front_end s, C++ $((SECONDS - start - front_end)) s" >"$model/seconds"
    fi
    touch "$model/finished"
    exit 0
  fi

  name=$3 filelist=$4 top=$5 seed=$6
  shift 6
  dir=$OUT/$kind/$name
  rm -rf "$dir"
  mkdir -p "$dir"
  if [ "$kind" = sim ]; then
    # Each simulator run is held to one core, the core of its job slot. The simulator's helper threads spin
    # while they wait, so with eight runs on eight cores a free run took two to four times the CPU time of a
    # held one, for the same log.
    read -r -a cpus <<<"$CPUS"
    taskset -c "${cpus[$((SLOT % ${#cpus[@]}))]}" timeout -k 10 "$TEST_TIMEOUT" "$SIM_RUN" "$filelist" "$top" \
      "$seed" "$@" </dev/null >"$dir/run.log" 2>&1
    status=$?
  else
    # A Verilator run waits for its model, which builds beside the simulator runs.
    model=$(model_dir "$filelist" "$top")
    while [ ! -f "$model/finished" ] && kill -0 "$BUILDS" 2>/dev/null; do sleep 1; done
    if [ ! -f "$model/built" ]; then
      echo "no model, see $model/build.log" >"$dir/result"
      exit 0
    fi
    timeout -k 10 "$TEST_TIMEOUT" "$model/obj/V$top" "+verilator+seed+$seed" +verilator+rand+reset+2 \
      "+verilator+coverage+file+$dir/coverage.dat" "$@" </dev/null >"$dir/run.log" 2>&1
    status=$?
  fi

  if [ $status -eq 124 ] || [ $status -eq 137 ]; then
    echo "time-out after $TEST_TIMEOUT s" >"$dir/result"
  elif [ $status -ne 0 ]; then
    echo "exit code $status" >"$dir/result"
  elif grep -q '^TEST FAILED' "$dir/run.log"; then
    echo "TEST FAILED printed" >"$dir/result"
  elif ! grep -Eq '^TEST PASSED( |$)' "$dir/run.log"; then
    echo "no TEST PASSED line" >"$dir/result"
  else
    echo PASS >"$dir/result"
  fi
  exit 0
fi

list=$1 known=$2
export OUT=$3
if [ -z "${SIM_RUN:-}" ]; then
  echo "test: SIM_RUN is not set" >&2
  exit 2
fi
if [ ! -f "$list" ]; then
  echo "test: $list is missing" >&2
  exit 2
fi

# TEST LIST
declare -A listed reason models
names=()
tests=()
line_number=0
while IFS= read -r line || [ -n "$line" ]; do
  line_number=$((line_number + 1))
  read -r -a words <<<"${line%%#*}"
  [ ${#words[@]} -eq 0 ] && continue
  name=${words[0]}
  if [ ${#words[@]} -lt 4 ] || [[ ! $name =~ ^[A-Za-z0-9_.-]+$ ]] || [[ ! ${words[3]} =~ ^[1-9][0-9]*$ ]]; then
    echo "$list:$line_number: expected 'name filelist top seed [+plusargs]' with a seed above 0" >&2
    exit 2
  fi
  if [ -n "${listed[$name]:-}" ]; then
    echo "$list:$line_number: test $name is listed twice" >&2
    exit 2
  fi
  for word in "${words[@]:4}"; do
    if [[ $word != +* ]]; then
      echo "$list:$line_number: $word is not a plusarg" >&2
      exit 2
    fi
  done
  listed[$name]=1
  names+=("$name")
  tests+=("${words[*]}")
  models["${words[1]} ${words[2]}"]=1
done <"$list"

if [ ${#names[@]} -eq 0 ]; then
  echo "test: $list lists no test" >&2
  echo "0 passed, 0 failed"
  exit 1
fi

# KNOWN ISSUES
# An entry is 'name [sim|verilator] reason'. Without a simulator it covers both runs of the test. The entry
# named coverage belongs to make coverage.
if [ -f "$known" ]; then
  line_number=0
  while IFS= read -r line || [ -n "$line" ]; do
    line_number=$((line_number + 1))
    read -r name text <<<"${line%%#*}"
    [ -z "$name" ] || [ "$name" = coverage ] && continue
    simulators="sim verilator"
    read -r first rest <<<"$text"
    if [ "$first" = sim ] || [ "$first" = verilator ]; then
      simulators=$first
      text=$rest
    fi
    if [ -z "$text" ] || [ -z "${listed[$name]:-}" ]; then
      echo "$known:$line_number: expected a test of $list, an optional simulator and a reason" >&2
      exit 2
    fi
    for simulator in $simulators; do
      if [ -n "${reason[$simulator/$name]:-}" ]; then
        echo "$known:$line_number: $name is listed twice for $simulator" >&2
        exit 2
      fi
      reason[$simulator/$name]=$text
    done
  done <"$known"
fi

# RUNS
# The Verilator models build under one make, which shares its jobs among the front ends and C++ compiles
# of all models. The model with the most tests is started first, so the top-level model's single-threaded
# front end runs while the unit benches compile. The simulator runs start beside the builds at a lower
# priority, so they fill the cores that the builds leave idle and yield them to the compiles. Each
# Verilator run waits for its model, and the unit benches' runs come first because their models are ready
# first.
echo "test: ${#names[@]} tests, ${#models[@]} Verilator models, $jobs jobs"
start=$SECONDS
mkdir -p "$OUT"
for key in "${!models[@]}"; do
  count=0
  for test in "${tests[@]}"; do
    read -r _ filelist top _ <<<"$test"
    [ "$filelist $top" = "$key" ] && count=$((count + 1))
  done
  echo "$count $key"
done | sort -k1,1nr -k2 >"$OUT/models.txt"
rm -rf "$OUT/verilator/models"/*/finished
script=$(realpath "$0")
awk -v script="$script" '
  { targets = targets " model" NR; recipes = recipes "model" NR ": runtime\n\t+@bash " script " --job build " $2 " " $3 "\n" }
  END { printf ".PHONY: all runtime%s\nall:%s\nruntime:\n\t+@bash %s --job runtime\n%s", targets, targets, script, recipes }' \
  "$OUT/models.txt" >"$OUT/models.mk"
unset BUILD_JOBS MAKEFLAGS MFLAGS
make -f "$OUT/models.mk" -j "$jobs" </dev/null >"$OUT/models.log" 2>&1 &
export BUILDS=$!
CPUS=$(python3 -c 'import os; print(*sorted(os.sched_getaffinity(0)))')
export CPUS
for test in "${tests[@]}"; do echo "sim $test"; done |
  xargs -r -P "$jobs" -L 1 --process-slot-var=SLOT nice -n 10 bash "$0" --job &
simulator_runs=$!
for key in $(awk '{ print $2 "|" $3 }' "$OUT/models.txt" | tac); do
  for test in "${tests[@]}"; do
    read -r _ filelist top _ <<<"$test"
    [ "$filelist|$top" = "$key" ] && echo "verilator $test"
  done
done | xargs -r -P "$jobs" -L 1 bash "$0" --job &
verilator_runs=$!
wait "$BUILDS"
echo "test: models built in $((SECONDS - start)) s"
cat "$OUT/verilator/models"/*/seconds 2>/dev/null | sed 's/^/test: /'
wait $verilator_runs
echo "test: Verilator runs done at $((SECONDS - start)) s"
wait $simulator_runs
echo "test: simulator runs done at $((SECONDS - start)) s"

# SUMMARY
passed=0 failed=0 known_failing=0 known_passing=0
for simulator in sim verilator; do
  for name in "${names[@]}"; do
    result=$(cat "$OUT/$simulator/$name/result" 2>/dev/null || echo "no result")
    known_reason=${reason[$simulator/$name]:-}
    if [ "$result" = PASS ]; then
      passed=$((passed + 1))
      [ -n "$known_reason" ] && known_passing=$((known_passing + 1))
      printf '%-10s %-36s PASS\n' "$simulator" "$name"
    elif [ -n "$known_reason" ]; then
      known_failing=$((known_failing + 1))
      printf '%-10s %-36s KNOWN ISSUE (%s): %s\n' "$simulator" "$name" "$result" "$known_reason"
    else
      failed=$((failed + 1))
      printf '%-10s %-36s FAIL (%s) %s\n' "$simulator" "$name" "$result" "$OUT/$simulator/$name/run.log"
    fi
  done
done
if [ $((known_failing + known_passing)) -gt 0 ]; then
  echo "known issues: $known_failing failing as listed, $known_passing passing"
fi
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
