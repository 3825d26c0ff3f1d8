#!/usr/bin/env bash
set -uo pipefail
export TEST_TIMEOUT=${TEST_TIMEOUT:-600}

# Prints the file list, top, seed and plusargs of a test.
test_line() {
  sed 's/#.*//' "$TEST_LIST" | awk -v name="$1" '$1 == name && NF >= 4 { $1 = ""; print; exit }'
}

# Runs a test on the copy in a folder and prints passed, failed, time-out or no-build.
run_test() {
  local dir=$1 arguments status
  read -r -a arguments <<<"$(test_line "$2")"
  # Held to the core of its job slot, as in the test runner, because the simulator's helper threads spin.
  read -r -a cpus <<<"$CPUS"
  (cd "$dir" && taskset -c "${cpus[$((SLOT % ${#cpus[@]}))]}" timeout -k 10 "$TEST_TIMEOUT" "$SIM" \
    "${arguments[@]}" </dev/null >run.log 2>&1)
  status=$?
  if [ $status -eq 124 ] || [ $status -eq 137 ]; then
    echo time-out
  elif [ $status -eq 0 ] && grep -Eq '^TEST PASSED( |$)' "$dir/run.log" && ! grep -q '^TEST FAILED' "$dir/run.log"; then
    echo passed
  elif grep -Eq '^TEST (PASSED|FAILED)' "$dir/run.log"; then
    echo failed
  else
    # Every testbench prints a verdict, from its watchdog too, so a run without one never built.
    echo no-build
  fi
}

# ONE JOB
# Either base_TEST, which runs the test unmutated, or a mutant id. Only rtl/ is copied.
if [ "${1:-}" = --job ]; then
  name=$2
  dir=$OUT/$name
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir"/
  for entry in *; do
    [ "$entry" = rtl ] || [ "$entry" = build ] || ln -s "$PWD/$entry" "$dir/$entry"
  done
  if [[ $name == base_* ]]; then
    run_test "$dir" "${name#base_}" >"$dir/result"
    exit 0
  fi

  IFS=$'\t' read -r _ _ file line _ _ old new test _ < <(awk -F '\t' -v id="$name" '$1 == id' "$TABLE")
  # A line that edits above it have moved is found again by its text, the nearest copy if there are several.
  if [ "$(sed -n "${line}p" "$dir/$file")" != "$old" ]; then
    moved=$(OLD=$old awk -v want="$line" '$0 == ENVIRON["OLD"] {
        distance = NR > want ? NR - want : want - NR
        if (best == "" || distance < best) { best = distance; found = NR }
      } END { print found }' "$dir/$file")
    if [ -z "$moved" ]; then
      echo "line gone" >"$dir/result"
      exit 0
    fi
    line=$moved
  fi
  NEW=$new awk -v line="$line" 'NR == line { print ENVIRON["NEW"]; next } { print }' "$dir/$file" >"$dir/mutant"
  mv "$dir/mutant" "$dir/$file"
  run_test "$dir" "$test" | sed 's/^failed$/killed/; s/^passed$/survived/' >"$dir/result"
  exit 0
fi

# ARGUMENTS
# MUTANT_FOLDER TEST_LIST OUT UNITS, where UNITS is a file of enabled units or the word all
export TABLE=$1/mutants.tsv TEST_LIST=$2 OUT=$3
waivers=$1/waivers.tsv
selection=$4
if [ -z "${SIM_RUN:-}" ]; then
  echo "mutants: SIM_RUN is not set" >&2
  exit 2
fi
for file in "$TABLE" "$TEST_LIST" "$SIM_RUN"; do
  [ -f "$file" ] || { echo "mutants: $file is missing" >&2; exit 2; }
done
SIM=$(realpath "$SIM_RUN")
export SIM
if [ "$selection" = all ]; then
  units=$(awk -F '\t' '!/^#/ && NF { print $2 }' "$TABLE" | sort -u)
elif [ -f "$selection" ]; then
  units=$(sed 's/#.*//' "$selection" | tr -s ' \t' '\n' | sed '/^$/d')
else
  echo "mutants: $selection is missing" >&2
  exit 2
fi

# WAIVERS
declare -A waived=()
if [ -f "$waivers" ]; then
  while IFS=$'\t' read -r id reason; do
    [[ -z $id || $id == \#* ]] && continue
    if [ -z "$reason" ]; then
      echo "mutants: the waiver of $id gives no reason" >&2
      exit 2
    fi
    waived[$id]=$reason
  done <"$waivers"
fi
if [ ${#waived[@]} -gt 2 ]; then
  echo "mutants: ${#waived[@]} waivers where at most 2 are allowed" >&2
  exit 2
fi

# SELECTED ROWS
ids=()
declare -A tests=() described=()
while IFS=$'\t' read -r id unit file line class operator _ _ test _; do
  [[ -z $id || $id == \#* ]] && continue
  grep -qxF "$unit" <<<"$units" || continue
  ids+=("$id")
  tests[$id]=$test
  described[$id]="$unit $file:$line $class $operator $test"
done <"$TABLE"
if [ ${#ids[@]} -eq 0 ]; then
  echo "mutants: no row belongs to a selected unit" >&2
  exit 1
fi

# UNMUTATED RUNS
# A test that fails unmutated would count every mutant as killed, so its mutants do not run. Where
# MUTANT_BASE names the simulator runs of the test target on these sources, a test that passed there is
# not run again.
start=$SECONDS
jobs=${JOBS:-$(nproc)}
mkdir -p "$OUT"
declare -A base=()
runnable=()
for test in $(printf '%s\n' "${tests[@]}" | sort -u); do
  if [ -z "$(test_line "$test")" ]; then
    base[$test]="not run, $test is not in $TEST_LIST"
  elif [ -n "${MUTANT_BASE:-}" ] && [ "$(cat "$MUTANT_BASE/$test/result" 2>/dev/null)" = PASS ]; then
    mkdir -p "$OUT/base_$test"
    echo passed >"$OUT/base_$test/result"
  else
    runnable+=("base_$test")
  fi
done
CPUS=$(python3 -c 'import os; print(*sorted(os.sched_getaffinity(0)))')
export CPUS
[ ${#runnable[@]} -eq 0 ] ||
  printf '%s\n' "${runnable[@]}" | xargs -r -L 1 -P "$jobs" --process-slot-var=SLOT bash "$0" --job
for test in $(printf '%s\n' "${tests[@]}" | sort -u); do
  [ -n "${base[$test]:-}" ] && continue
  result=$(cat "$OUT/base_$test/result")
  [ "$result" = passed ] || base[$test]="not run, $test does not pass unmutated ($result)"
done

# MUTANT RUNS
for id in "${ids[@]}"; do
  [ -z "${base[${tests[$id]}]:-}" ] && echo "$id"
done | xargs -r -L 1 -P "$jobs" --process-slot-var=SLOT bash "$0" --job

# SUMMARY
killed=0 survived=0 no_build=0 failing=0
declare -A others=()
for id in "${ids[@]}"; do
  result=${base[${tests[$id]}]:-$(cat "$OUT/$id/result" 2>/dev/null || echo "no result")}
  case $result in
    killed) killed=$((killed + 1)) ;;
    survived)
      survived=$((survived + 1))
      if [ -n "${waived[$id]:-}" ]; then
        result="survived, waived: ${waived[$id]}"
      else
        failing=$((failing + 1))
      fi
      ;;
    no-build) no_build=$((no_build + 1)) failing=$((failing + 1)) ;;
    *)
      others[${result%%,*}]=$((${others[${result%%,*}]:-0} + 1))
      failing=$((failing + 1))
      ;;
  esac
  printf '%-5s %-52s %s\n' "$id" "${described[$id]}" "$result"
done
line="mutants: ${#ids[@]} rows in $((SECONDS - start)) s"
for other in "${!others[@]}"; do
  line+=", ${others[$other]} $other"
done
echo "$line"
echo "$killed killed, $survived survived, $no_build no-build"
[ $failing -eq 0 ]
