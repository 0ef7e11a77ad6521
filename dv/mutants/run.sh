#!/usr/bin/env bash
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
repo=${REPO:-$(cd "$here/../.." && pwd)}
build=${BUILD:-$repo/build}
out=$build/mutants
table=$here/mutants.tsv
waivers=$here/waivers.tsv

# Slack on top of four times the unmodified run, for a loaded machine.
TIMEOUT_SLACK=900
# The sequential proofs of protocol/ run PDR beside the other copies, and M93's took from
# under two minutes to more than fifteen on the loaded machine.
EQUIV_TIMEOUT=1800
MAX_WAIVERS=2
BUILD_JOBS=1

# A copy builds its unit at -O0 where that saves more build time than the slower run costs.
# The tests below run several times longer at -O0 than the -O1 build adds, so their copies
# keep -O1. A waived or surviving row runs the whole target, which decides test_align.
LONG_TESTS="common_codec test_align test_ref test_stats test_tone"

# Copies share one compiler cache, so a copy compiles little more than the mutated unit.
OBJCACHE=
if command -v ccache > /dev/null 2>&1; then OBJCACHE=ccache; fi

# Rows of the table without comments and header, one per line.
table_rows() {
  awk -F'\t' '/^#/ { next } ++rows > 1 && NF >= 7' "$table"
}

row_field() {
  table_rows | awk -F'\t' -v id="$1" -v field="$2" '$1 == id { print $field }'
}

# Runs one make target in a tree, with the environment of an outer make removed.
# One copy per core, each compiling with one job, keeps every core busy through the
# serial steps of a copy (tree copy, verilation, the test run). Further arguments go
# to make.
run_target() {
  local tree=$1 target_build=$2 target=$3 limit=$4 log=$5
  shift 5
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL -u REPO -u BUILD \
    OBJCACHE="$OBJCACHE" CCACHE_DIR="$out/ccache" CCACHE_BASEDIR="$tree" CCACHE_NOHASHDIR=1 \
    timeout -k 30 "$limit" make -C "$tree" BUILD="$target_build" \
    VERILATOR="${VERILATOR:-verilator} --build-jobs $BUILD_JOBS" "$@" "$target" > "$log" 2>&1
}

# A failed build leaves a compiler error in one of the build logs.
build_failed() {
  grep -rqsE -e '^%Error' -e ': error:' -e 'Exiting due to' --include=build.log "$1"
}

# ONE MUTANT
if [ "${1:-}" = "--one" ]; then
  id=$2
  file=$(row_field "$id" 2)
  line=$(row_field "$id" 3)
  old=$(row_field "$id" 5)
  new=$(row_field "$id" 6)
  target=$(row_field "$id" 7)
  copy=$out/$id
  record() {
    printf '%s\t%s\t%s\n' "$id" "$1" "$2" > "$out/results/$id"
  }

  baseline=$(awk -F'\t' -v target="$target" '$1 == target { print $2 "\t" $3 }' "$out/baseline.tsv")
  if [ "${baseline%%$'\t'*}" != "pass" ]; then
    record baseline-fail 0
    exit 0
  fi
  limit=$((4 * ${baseline##*$'\t'} + TIMEOUT_SLACK))

  rm -rf "$copy"
  mkdir -p "$copy"
  cp -a "$out/tree/." "$copy/"
  if ! python3 "$here/mutate.py" apply "$copy/$file" "$line" "$old" "$new"; then
    record line-gone 0
    exit 0
  fi

  start=$(date +%s)
  status=0
  # A copy needs no coverage data, so it builds without the counters, which also makes
  # it run faster than the baseline its limit comes from.
  level=-O0
  case " $LONG_TESTS " in *" $target "*) level=-O1 ;; esac
  run_target "$copy" "$copy/build" "$target" "$limit" "$copy/test.log" COVERAGE=0 \
    UNIT_LEVEL="$level" || status=$?
  seconds=$(($(date +%s) - start))
  if [ "$status" -eq 0 ] && grep -qx "$id" "$out/waived.txt"; then
    record waived "$seconds"
  elif [ "$status" -eq 0 ]; then

    # A survivor that the equivalence check proves harmless is no failure.
    if REPO=$out/tree BUILD=$build timeout -k 30 "$EQUIV_TIMEOUT" bash "$here/equiv.sh" "$id" \
      > "$copy/equiv.log" 2>&1; then
      record equivalent "$seconds"
    else
      record survived "$seconds"
    fi
  elif [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    record timeout "$seconds"
  elif build_failed "$copy/build"; then
    record no-build "$seconds"
  else
    record killed "$seconds"
  fi

  # Objects and generated sources are large, logs are kept.
  find "$copy/build" -type f \( -name '*.o' -o -name '*.a' -o -name '*.gch' -o -name '*.cpp' \
    -o -name '*.h' \) -delete 2> /dev/null || true
  exit 0
fi

# SETTINGS
jobs=$(nproc)
[ "$jobs" -ge 1 ] || jobs=1
units_file=""
while getopts "j:u:" option; do
  case "$option" in
    j) jobs=$OPTARG ;;
    u) units_file=$OPTARG ;;
    *)
      echo "usage: run.sh [-j JOBS] [-u UNITS_FILE] [ID...]" >&2
      exit 2
      ;;
  esac
done
shift $((OPTIND - 1))

# ROWS
mkdir -p "$out"
table_rows > "$out/rows.tsv"
if [ -n "$units_file" ]; then
  awk '!/^[[:space:]]*#/ && NF { print $1 }' "$units_file" > "$out/units.txt"
  awk -F'\t' 'FILENAME == ARGV[1] { enabled[$1] = 1; next }
    { split($2, part, "/"); if (part[2] in enabled) print }' "$out/units.txt" "$out/rows.tsv" \
    > "$out/selected.tsv"
else
  cp "$out/rows.tsv" "$out/selected.tsv"
fi
if [ "$#" -gt 0 ]; then
  printf '%s\n' "$@" > "$out/ids.txt"
  awk -F'\t' 'FILENAME == ARGV[1] { wanted[$1] = 1; next } $1 in wanted' \
    "$out/ids.txt" "$out/selected.tsv" > "$out/selected.ids"
  mv "$out/selected.ids" "$out/selected.tsv"
  for id in "$@"; do
    awk -F'\t' -v id="$id" '$1 == id { found = 1 } END { exit !found }' "$out/selected.tsv" \
      || { echo "run.sh: no row $id in the selection" >&2; exit 2; }
  done
fi
if [ ! -s "$out/selected.tsv" ]; then
  echo "run.sh: no rows selected" >&2
  exit 1
fi

# WAIVERS
: > "$out/waived.txt"
if [ -f "$waivers" ]; then
  awk -F'\t' '!/^[[:space:]]*#/ && NF { print $1 }' "$waivers" > "$out/waived.txt"
  if [ "$(wc -l < "$out/waived.txt")" -gt "$MAX_WAIVERS" ]; then
    echo "run.sh: more than $MAX_WAIVERS waivers in $waivers" >&2
    exit 1
  fi
  if awk -F'\t' '!/^[[:space:]]*#/ && NF && (NF < 2 || $2 == "") { bad = 1 } END { exit !bad }' \
    "$waivers"; then
    echo "run.sh: every waiver needs a reason" >&2
    exit 1
  fi
fi

# SNAPSHOT OF THE TREE
# Tracked files and untracked ones that git does not ignore, as they are now.
rm -rf "$out/tree"
mkdir -p "$out/tree"
git -C "$repo" ls-files -z --cached --others --exclude-standard \
  | (cd "$repo" && xargs -0 -r sh -c 'for f; do [ -e "$f" ] && printf "%s\0" "$f"; done' sh) \
  | tar -C "$repo" --null -T - -cf - | tar -C "$out/tree" -xf -

# UNMODIFIED RUNS
# A test that fails without a fault cannot kill one, so its rows are not run. A test
# that passed in the test stage, after the last change to any file of the snapshot,
# is taken from its record in the build folder. Any other test runs again in the
# repository's own build folder, where the test stage has usually built it already.
cut -f7 "$out/selected.tsv" | sort -u > "$out/targets.txt"
rm -rf "$out/baseline"
mkdir -p "$out/baseline"
export out here repo build TIMEOUT_SLACK BUILD_JOBS OBJCACHE
baseline_one() {
  local target=$1 start status=0 record=$build/unit_records/$1 seconds=
  if [ -f "$record" ] && [ -z "$(find "$out/tree" ! -type d -newer "$record" -print -quit)" ]; then
    seconds=$(cat "$record")
  fi
  if [[ "$seconds" =~ ^[0-9]+$ ]]; then
    printf '%s\tpass\t%s\trecord\n' "$target" "$seconds"
    return
  fi
  start=$(date +%s)
  run_target "$repo" "$build" "$target" 3600 "$out/baseline/$target.log" || status=$?
  if [ "$status" -eq 0 ]; then
    printf '%s\tpass\t%s\trun\n' "$target" "$(($(date +%s) - start))"
  else
    printf '%s\tfail\t%s\trun\n' "$target" "$(($(date +%s) - start))"
  fi
}
export -f baseline_one run_target
xargs -P "$jobs" -I '{}' bash -c 'baseline_one "$1"' sh '{}' < "$out/targets.txt" \
  > "$out/baseline.tsv"
while IFS=$'\t' read -r target result seconds source; do
  echo "unmodified $target: $result (${seconds} s, $source)"
done < "$out/baseline.tsv"

# MUTANTS
rm -rf "$out/results"
mkdir -p "$out/results"
# Rows of the longest unmodified runs start first, so that no long row starts last. One row
# of each test goes ahead of the others, because copies of one test that build at the same
# time all miss the compiler cache. The later rows of that test then find its objects there.
start=$(date +%s)
awk -F'\t' 'FILENAME == ARGV[1] { seconds[$1] = $3; next }
  { print (seen[$7]++ ? 1 : 0) "\t" seconds[$7] + 0 "\t" $1 }' \
  "$out/baseline.tsv" "$out/selected.tsv" | sort -s -k1,1n -k2,2nr | cut -f3 \
  | xargs -P "$jobs" -n 1 bash "$0" --one
elapsed=$(($(date +%s) - start))

# RESULTS
killed=0
failed=0
failures=
skipped=0
printf 'id\tfile\tline\tkind\ttest\tresult\tseconds\n' > "$out/results.tsv"
while IFS=$'\t' read -r id file line kind _ _ target; do
  result=missing
  seconds=0
  if [ -f "$out/results/$id" ]; then
    IFS=$'\t' read -r _ result seconds < "$out/results/$id"
  fi
  case "$result" in
    killed) killed=$((killed + 1)) ;;
    equivalent | waived | no-build | line-gone) skipped=$((skipped + 1)) ;;
    *)
      failed=$((failed + 1))
      failures="${failures:+$failures, }$id $result"
      ;;
  esac
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$kind" "$target" "$result" "$seconds" \
    >> "$out/results.tsv"
  printf '%-4s %-13s %-17s %s:%s\n' "$id" "$result" "$target" "$file" "$line"
done < "$out/selected.tsv"

broken=$(awk -F'\t' '$6 == "no-build" || $6 == "line-gone" { print $1 }' "$out/results.tsv" | xargs)
if [ -n "$broken" ]; then
  echo "rows that must leave the table (no build or line gone): $broken"
fi
if [ -n "$failures" ]; then
  echo "failed rows: $failures"
fi
echo "mutants took ${elapsed} s with $jobs jobs"
echo "$killed passed, $failed failed, $skipped skipped"
[ "$failed" -eq 0 ] && [ -z "$broken" ]
