#!/usr/bin/env bash
set -uo pipefail
jobs=${JOBS:-$(nproc)}
export TEST_TIMEOUT=${TEST_TIMEOUT:-600} BUILD_TIMEOUT=${BUILD_TIMEOUT:-3600}

# One Verilator model serves every test with the same file list and top.
model_dir() {
  echo "$OUT/verilator/models/$2-$(printf '%s' "$1" | md5sum | cut -c1-8)"
}

# ONE JOB
if [ "${1:-}" = --job ]; then
  kind=$2
  if [ "$kind" = build ]; then
    model=$(model_dir "$3" "$4")
    mkdir -p "$model"
    rm -f "$model/built"
    # The slow path is built at -O0 and the evaluation loop at -O1. The testbench's processes, whose tasks
    # Verilator inlines into single functions of tens of megabytes, are built at -O0 too, because -O1 spends
    # most of the build on them and they run little code per cycle.
    start=$SECONDS
    if timeout -k 10 "$BUILD_TIMEOUT" verilator --cc --exe --main --assert --timing -Wno-fatal \
      --x-assign unique --x-initial unique --output-split 5000 +incdir+rtl \
      --top-module "$4" -f "$3" --Mdir "$model/obj" </dev/null >"$model/build.log" 2>&1; then
      {
        echo "OPT_SLOW = -O0"
        echo "OPT_FAST = -O1"
        echo "OPT_GLOBAL = -O1"
        # The precompiled header must match the options, so these files take the slow path's header.
        find "$model/obj" -maxdepth 1 -name '*.cpp' -size +8M -printf '%f\n' | sed 's/\.cpp$//' |
          awk '{ print $0 ".o: OPT_FAST = -O0"; print $0 ".o: VK_PCH_I_FAST = $(VK_PCH_I_SLOW)" }'
      } >"$model/obj/opt.mk"
      remaining=$((BUILD_TIMEOUT - (SECONDS - start)))
      if [ $remaining -gt 0 ] && timeout -k 10 "$remaining" make -C "$model/obj" -f "V$4.mk" -f opt.mk \
        -j "$BUILD_JOBS" </dev/null >>"$model/build.log" 2>&1; then
        touch "$model/built"
      fi
    fi
    exit 0
  fi

  name=$3 filelist=$4 top=$5 seed=$6
  shift 6
  dir=$OUT/$kind/$name
  rm -rf "$dir"
  mkdir -p "$dir"
  if [ "$kind" = sim ]; then
    timeout -k 10 "$TEST_TIMEOUT" "$SIM_RUN" "$filelist" "$top" "$seed" "$@" </dev/null >"$dir/run.log" 2>&1
    status=$?
  else
    model=$(model_dir "$filelist" "$top")
    if [ ! -f "$model/built" ]; then
      echo "no model, see $model/build.log" >"$dir/result"
      exit 0
    fi
    timeout -k 10 "$TEST_TIMEOUT" "$model/obj/V$top" "+verilator+seed+$seed" +verilator+rand+reset+2 "$@" \
      </dev/null >"$dir/run.log" 2>&1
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
# An entry is 'name [sim|verilator] reason'. Without a simulator it covers both runs of the test.
if [ -f "$known" ]; then
  line_number=0
  while IFS= read -r line || [ -n "$line" ]; do
    line_number=$((line_number + 1))
    read -r name text <<<"${line%%#*}"
    [ -z "$name" ] && continue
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
# Every Verilator model is built first, each with all cores, so that the large top-level model never competes
# with simulator runs for its build time limit. The runs of both simulators follow.
export BUILD_JOBS=$jobs
echo "test: ${#names[@]} tests, ${#models[@]} Verilator models, $jobs jobs"
build_start=$SECONDS
for key in "${!models[@]}"; do echo "build $key"; done | xargs -P "$jobs" -L 1 bash "$0" --job
echo "test: models built in $((SECONDS - build_start)) s"
{
  for test in "${tests[@]}"; do echo "sim $test"; done
  for test in "${tests[@]}"; do echo "verilator $test"; done
} | xargs -P "$jobs" -L 1 bash "$0" --job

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
