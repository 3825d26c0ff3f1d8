#!/usr/bin/env bash
set -uo pipefail
out=${1:-build/formal}
jobs=${FORMAL_JOBS:-4}
limit=${FORMAL_TIMEOUT:-600}
root=$(pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)

# ONE TASK
if [ "${FORMAL_TASK:-}" ]; then
  file=$2 task=${3:-}
  name=$(basename "$file" .sby)${task:+_$task}
  rm -rf "$out/$name"
  start=$SECONDS
  (cd "$(dirname "$file")" && timeout -k 10 "$limit" sby -f -d "$out/$name" "$(basename "$file")" $task) \
    >"$out/$name.log" 2>&1
  rc=$?
  status=$(awk 'NR == 1 { print $1 }' "$out/$name/status" 2>/dev/null)
  [ $rc -eq 124 ] && status=TIMEOUT
  [ -n "$status" ] || status=ERROR
  if [ "$status" = PASS ] && [ $rc -eq 0 ]; then
    printf 'PASS    %-28s %4ds\n' "$name" $((SECONDS - start))
  else
    printf 'FAIL    %-28s %4ds  %s (exit %d), see %s\n' "$name" $((SECONDS - start)) "$status" $rc "$out/$name.log"
  fi
  exit 0
fi

# TASK LIST
files=$(find "$root/formal" -name '*.sby' | sort)
if [ -z "$files" ]; then
  echo "formal: no .sby file under formal/" >&2
  exit 1
fi
list=()
for file in $files; do
  tasks=$(cd "$(dirname "$file")" && sby --dumptasks "$(basename "$file")") || {
    echo "FAIL    $(basename "$file" .sby): task list unreadable"
    exit 1
  }
  [ -n "$tasks" ] || tasks=-
  for task in $tasks; do
    name=$(basename "$file" .sby)$([ "$task" = - ] || echo "_$task")
    case " ${FORMAL_SKIP:-} " in
      *" $name "*) echo "formal: $name left out" >&2; continue ;;
    esac
    list+=("$file" "$([ "$task" = - ] || echo "$task")")
  done
done

# RUN
printf '%s\0' "${list[@]}" | FORMAL_TASK=1 xargs -0 -n 2 -P "$jobs" "$0" "$out" >"$out/summary.txt"
sort -k2 "$out/summary.txt" -o "$out/summary.txt"
cat "$out/summary.txt"
total=$(( ${#list[@]} / 2 ))
passed=$(grep -c '^PASS' "$out/summary.txt")
echo "formal: $passed of $total proofs pass"
[ "$passed" -eq "$total" ]
