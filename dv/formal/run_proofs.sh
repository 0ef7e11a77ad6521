#!/bin/sh
# Runs every task of the .sby files here, JOBS at a time, and prints one line
# per task with its result, its kind and its wall time.
# Usage: run_proofs.sh BUILD_DIR JOBS [SBY]
set -u

build=$1
jobs=$2
sby=${3:-sby}
here=$(cd "$(dirname "$0")" && pwd)

# ONE TASK
# A task passes only when sby exits 0 and its status file reads PASS, so a
# timeout, an unknown result or a missing solver counts as failed.
if [ "${PROOF_TASK:-}" != "" ]; then
  file=$1
  task=$2
  name=${file%.sby}
  [ "$task" = . ] && task= || name=${name}_$task
  config=$("$sby" --dumpcfg "$file" $task 2>/dev/null)
  mode=$(printf '%s\n' "$config" | sed -n 's/^mode *//p' | head -n 1)
  depth=$(printf '%s\n' "$config" | sed -n 's/^depth *//p' | head -n 1)
  case $mode in
    prove) kind="complete" ;;
    bmc) kind="bounded, depth ${depth:-20}" ;;
    *) kind="mode ${mode:-unknown}" ;;
  esac
  rm -rf "$PROOF_BUILD/$name"
  start=$(date +%s)
  "$sby" -f -d "$PROOF_BUILD/$name" "$file" $task > "$PROOF_BUILD/$name.log" 2>&1
  code=$?
  seconds=$(($(date +%s) - start))
  status=$(cut -d ' ' -f 1 "$PROOF_BUILD/$name/status" 2>/dev/null)
  if [ $code -eq 0 ] && [ "$status" = PASS ] && [ "$mode" = prove -o "$mode" = bmc ]; then
    printf '%-24s PASS %5d s  %s\n' "$name" "$seconds" "$kind"
  else
    printf '%-24s FAIL %5d s  %s, %s, see %s\n' "$name" "$seconds" "$kind" \
      "${status:-no result}" "$PROOF_BUILD/$name.log"
    grep -h 'Assert failed' "$PROOF_BUILD/$name.log" | sed 's/^.*Assert failed/  failed/' | sort -u
  fi
  exit 0
fi

# TASK LIST
# sby takes the [files] paths from the working directory, hence the cd.
mkdir -p "$build"
cd "$here" || exit 1
list="$build/tasks"
: > "$list"
broken=0
for file in *.sby; do
  if ! tasks=$("$sby" --dumptasks "$file"); then
    echo "$file: task list unreadable"
    broken=$((broken + 1))
    continue
  fi
  for task in ${tasks:-.}; do
    echo "$file $task" >> "$list"
  done
done

# RUN
PROOF_TASK=1 PROOF_BUILD=$build xargs -P "$jobs" -L 1 "$here/run_proofs.sh" < "$list" \
  | tee "$build/results"
passed=$(grep -c '^[^ ]* *PASS ' "$build/results")
failed=$(grep -c '^[^ ]* *FAIL ' "$build/results")
missing=$(($(wc -l < "$list") - passed - failed))
failed=$((failed + broken + missing))
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
