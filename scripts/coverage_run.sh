#!/usr/bin/env bash
set -uo pipefail

list=$1 known=$2 runs=$3 out=$4 exclusions=$5
for file in "$list" "$exclusions"; do
  if [ ! -f "$file" ]; then
    echo "coverage: $file is missing" >&2
    exit 2
  fi
done

# TEST LIST
declare -A listed known_verilator
names=()
tests=()
models=()
while IFS= read -r line || [ -n "$line" ]; do
  read -r -a words <<<"${line%%#*}"
  [ ${#words[@]} -eq 0 ] && continue
  if [ ${#words[@]} -lt 4 ]; then
    echo "coverage: $list: cannot read '$line'" >&2
    exit 2
  fi
  name=${words[0]}
  listed[$name]=1
  names+=("$name")
  tests+=("${words[*]}")
  key="${words[1]} ${words[2]}"
  [[ " ${models[*]:-} " == *" $key "* ]] || models+=("$key")
done <"$list"
if [ ${#names[@]} -eq 0 ]; then
  echo "coverage: $list lists no test" >&2
  exit 2
fi

# KNOWN ISSUES
# A Verilator run of a test that is known to fail may fail, and its data is then left out. The entry named
# coverage says why the target is missed, and keeps a miss from failing the target.
known_reason=
if [ -f "$known" ]; then
  while IFS= read -r line || [ -n "$line" ]; do
    read -r name first rest <<<"${line%%#*}"
    [ -z "$name" ] && continue
    if [ "$name" = coverage ]; then
      known_reason="$first $rest"
      continue
    fi
    [ "$first" = sim ] && continue
    known_verilator[$name]=1
  done <"$known"
fi

# RUNS
# Every Verilator run of make test writes its coverage data beside its log.
status=0
data=()
mkdir -p "$out"
for name in "${names[@]}"; do
  dir=$runs/verilator/$name
  result=$(cat "$dir/result" 2>/dev/null || echo "no result")
  if [ "$result" = PASS ] && [ -s "$dir/coverage.dat" ]; then
    data+=("$dir/coverage.dat")
  elif [ "$result" = PASS ]; then
    printf 'coverage: %-36s FAIL (no coverage data) %s\n' "$name" "$dir"
    status=2
  elif [ -n "${known_verilator[$name]:-}" ]; then
    printf 'coverage: %-36s KNOWN ISSUE (%s), data left out\n' "$name" "$result"
  else
    printf 'coverage: %-36s FAIL (%s) %s\n' "$name" "$result" "$dir/run.log"
    status=2
  fi
done
echo "coverage: ${#data[@]} of ${#names[@]} Verilator runs give data"

# MERGE
if [ ${#data[@]} -eq 0 ]; then
  echo "coverage: no run left data to merge" >&2
  exit 2
fi
if ! verilator_coverage --write "$out/merged.dat" "${data[@]}" >"$out/merge.log" 2>&1; then
  echo "coverage: FAIL merge, see $out/merge.log"
  exit 2
fi
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" >>"$out/merge.log" 2>&1 || status=2

# PER BENCH
unit_args=()
rm -rf "$out/units"
mkdir -p "$out/units"
for key in "${models[@]}"; do
  read -r filelist top <<<"$key"
  unit_data=()
  for test in "${tests[@]}"; do
    read -r name test_filelist test_top _ <<<"$test"
    if [ "$test_filelist $test_top" = "$key" ] && [ "$(cat "$runs/verilator/$name/result" 2>/dev/null)" = PASS ]; then
      unit_data+=("$runs/verilator/$name/coverage.dat")
    fi
  done
  [ ${#unit_data[@]} -eq 0 ] && continue
  unit=$out/units/$top-$(printf '%s' "$filelist" | md5sum | cut -c1-8).dat
  if verilator_coverage --write "$unit" "${unit_data[@]}" >>"$out/merge.log" 2>&1; then
    unit_args+=(--unit "$top:$filelist=$unit")
  else
    echo "coverage: FAIL merge of $top's runs, see $out/merge.log"
    status=2
  fi
done

# REPORT
# The report exits with 1 when a target is missed and with 2 when it cannot measure.
python3 scripts/coverage_report.py --rtl-list "${RTL_LIST:-rtl/lcr_lsu.f}" --exclusions "$exclusions" \
  --plan-covers "${PLAN_COVERS:-dv/tb}" --target "${TARGET:-90}" "${unit_args[@]}" \
  "$out/merged.dat" "$out/report.txt"
report=$?
cat "$out/report.txt" 2>/dev/null
if [ $report -eq 1 ] && [ -n "$known_reason" ]; then
  echo "coverage: KNOWN ISSUE, target missed: $known_reason"
  report=0
elif [ $report -eq 0 ] && [ -n "$known_reason" ]; then
  echo "coverage: the target is met, so the known issue of coverage can leave $known"
fi
[ $report -gt $status ] && status=$report
exit $status
