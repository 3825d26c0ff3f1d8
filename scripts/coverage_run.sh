#!/usr/bin/env bash
set -uo pipefail
jobs=${JOBS:-$(nproc)}
export TEST_TIMEOUT=${TEST_TIMEOUT:-600} BUILD_TIMEOUT=${BUILD_TIMEOUT:-3600}

model_dir() {
  echo "$OUT/models/$2-$(printf '%s' "$1" | md5sum | cut -c1-8)"
}

# ONE JOB
if [ "${1:-}" = --job ]; then
  kind=$2
  if [ "$kind" = build ]; then
    model=$(model_dir "$3" "$4")
    mkdir -p "$model"
    rm -f "$model/built"
    start=$SECONDS
    if timeout -k 10 "$BUILD_TIMEOUT" verilator --cc --exe --main --assert --timing -Wno-fatal \
      --coverage-line --coverage-user --x-assign unique --x-initial unique --output-split 5000 +incdir+rtl \
      --top-module "$4" -f "$3" --Mdir "$model/obj" </dev/null >"$model/build.log" 2>&1; then
      # Same optimization split as the test models, so that the build time compares with theirs.
      {
        echo "OPT_SLOW = -O0"
        echo "OPT_FAST = -O1"
        echo "OPT_GLOBAL = -O1"
        find "$model/obj" -maxdepth 1 -name '*.cpp' -size +8M -printf '%f\n' | sed 's/\.cpp$//' |
          awk '{ print $0 ".o: OPT_FAST = -O0"; print $0 ".o: VK_PCH_I_FAST = $(VK_PCH_I_SLOW)" }'
      } >"$model/obj/opt.mk"
      remaining=$((BUILD_TIMEOUT - (SECONDS - start)))
      if [ $remaining -gt 0 ] && timeout -k 10 "$remaining" make -C "$model/obj" -f "V$4.mk" -f opt.mk \
        -j "$BUILD_JOBS" </dev/null >>"$model/build.log" 2>&1; then
        touch "$model/built"
      fi
    fi
    echo "$((SECONDS - start))" >"$model/build_seconds"
    exit 0
  fi

  name=$2 filelist=$3 top=$4 seed=$5
  shift 5
  dir=$OUT/runs/$name
  rm -rf "$dir"
  mkdir -p "$dir"
  model=$(model_dir "$filelist" "$top")
  if [ ! -f "$model/built" ]; then
    echo "no model, see $model/build.log" >"$dir/result"
    exit 0
  fi
  start=$SECONDS
  timeout -k 10 "$TEST_TIMEOUT" "$model/obj/V$top" "+verilator+seed+$seed" +verilator+rand+reset+2 \
    "+verilator+coverage+file+$dir/coverage.dat" "$@" </dev/null >"$dir/run.log" 2>&1
  status=$?
  echo "$((SECONDS - start))" >"$dir/seconds"

  if [ $status -eq 124 ] || [ $status -eq 137 ]; then
    echo "time-out after $TEST_TIMEOUT s" >"$dir/result"
  elif [ $status -ne 0 ]; then
    echo "exit code $status" >"$dir/result"
  elif grep -q '^TEST FAILED' "$dir/run.log"; then
    echo "TEST FAILED printed" >"$dir/result"
  elif ! grep -Eq '^TEST PASSED( |$)' "$dir/run.log"; then
    echo "no TEST PASSED line" >"$dir/result"
  elif [ ! -s "$dir/coverage.dat" ]; then
    echo "no coverage data written" >"$dir/result"
  else
    echo PASS >"$dir/result"
  fi
  exit 0
fi

list=$1 known=$2
export OUT=$3
exclusions=$4
if [ ! -f "$list" ]; then
  echo "coverage: $list is missing" >&2
  exit 2
fi
if [ ! -f "$exclusions" ]; then
  echo "coverage: $exclusions is missing" >&2
  exit 2
fi

# TEST LIST
# A run of a test that is known to fail under Verilator is not required to pass, but its data is left out.
declare -A listed known_verilator models
names=()
tests=()
while IFS= read -r line || [ -n "$line" ]; do
  read -r -a words <<<"${line%%#*}"
  [ ${#words[@]} -eq 0 ] && continue
  if [ ${#words[@]} -lt 4 ]; then
    echo "coverage: $list: cannot read '$line'" >&2
    exit 2
  fi
  name=${words[0]}
  if [ -n "${listed[$name]:-}" ]; then
    echo "coverage: $list: test $name is listed twice" >&2
    exit 2
  fi
  listed[$name]=1
  names+=("$name")
  tests+=("${words[*]}")
  models["${words[1]} ${words[2]}"]=1
done <"$list"
if [ ${#names[@]} -eq 0 ]; then
  echo "coverage: $list lists no test" >&2
  exit 1
fi
if [ -f "$known" ]; then
  while IFS= read -r line || [ -n "$line" ]; do
    read -r name first rest <<<"${line%%#*}"
    [ -z "$name" ] && continue
    [ "$first" = sim ] && continue
    known_verilator[$name]=1
  done <"$known"
fi

# BUILDS
# One model at a time with every job, as in the test runner.
export BUILD_JOBS=$jobs
mkdir -p "$OUT"
rm -rf "$OUT/runs"
echo "coverage: ${#names[@]} tests, ${#models[@]} models, $jobs jobs"
status=0
for key in "${!models[@]}"; do
  # shellcheck disable=SC2086
  bash "$0" --job build $key
  read -r filelist top <<<"$key"
  model=$(model_dir "$filelist" "$top")
  if [ -f "$model/built" ]; then
    echo "coverage: built $top ($filelist) in $(cat "$model/build_seconds") s"
  else
    echo "coverage: FAIL build of $top ($filelist), see $model/build.log"
    status=1
  fi
done

# RUNS
run_start=$SECONDS
for test in "${tests[@]}"; do echo "$test"; done | xargs -P "$jobs" -L 1 bash "$0" --job
echo "coverage: runs took $((SECONDS - run_start)) s"

data=()
for name in "${names[@]}"; do
  result=$(cat "$OUT/runs/$name/result" 2>/dev/null || echo "no result")
  if [ "$result" = PASS ]; then
    data+=("$OUT/runs/$name/coverage.dat")
    printf 'coverage: %-36s PASS (%s s)\n' "$name" "$(cat "$OUT/runs/$name/seconds")"
  elif [ -n "${known_verilator[$name]:-}" ]; then
    printf 'coverage: %-36s KNOWN ISSUE (%s), data left out\n' "$name" "$result"
  else
    printf 'coverage: %-36s FAIL (%s) %s\n' "$name" "$result" "$OUT/runs/$name/run.log"
    status=1
  fi
done

# MERGE AND REPORT
if [ ${#data[@]} -eq 0 ]; then
  echo "coverage: no run left data to merge" >&2
  exit 1
fi
if ! verilator_coverage --write "$OUT/merged.dat" "${data[@]}" >"$OUT/merge.log" 2>&1; then
  echo "coverage: FAIL merge, see $OUT/merge.log"
  exit 1
fi
verilator_coverage --write-info "$OUT/merged.info" "$OUT/merged.dat" >>"$OUT/merge.log" 2>&1 || status=1

unit_args=()
for key in "${!models[@]}"; do
  read -r filelist top <<<"$key"
  unit_data=()
  for test in "${tests[@]}"; do
    read -r name test_filelist test_top _ <<<"$test"
    if [ "$test_filelist $test_top" = "$key" ] && [ "$(cat "$OUT/runs/$name/result" 2>/dev/null)" = PASS ]; then
      unit_data+=("$OUT/runs/$name/coverage.dat")
    fi
  done
  [ ${#unit_data[@]} -eq 0 ] && continue
  unit=$OUT/units/$top-$(printf '%s' "$filelist" | md5sum | cut -c1-8).dat
  mkdir -p "$OUT/units"
  if verilator_coverage --write "$unit" "${unit_data[@]}" >>"$OUT/merge.log" 2>&1; then
    unit_args+=(--unit "$top:$filelist=$unit")
  else
    echo "coverage: FAIL merge of $top's runs, see $OUT/merge.log"
    status=1
  fi
done

python3 scripts/coverage_report.py --rtl-list "${RTL_LIST:-rtl/lcr_lsu.f}" --exclusions "$exclusions" \
  --plan-covers "${PLAN_COVERS:-dv/tb}" --target "${TARGET:-90}" "${unit_args[@]}" \
  "$OUT/merged.dat" "$OUT/report.txt" || status=1
cat "$OUT/report.txt"
exit $status
