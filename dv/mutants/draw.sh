#!/usr/bin/env bash
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
repo=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv

SEED="darmstadt-isp mutants"
FIRST_DRAW=30
UNIT_CAP=2  # rows per unit and kind before the cap is relaxed by one

# SETTINGS
add=0
case "${1:-}" in
  "") ;;
  --add)
    add=${2:?number of rows}
    ;;

  # A line that other edits only shifted keeps its row. Its text is never changed.
  --follow)
    exec python3 "$here/mutate.py" follow "$table" "$repo"
    ;;
  *)
    echo "usage: draw.sh [--add N | --follow]" >&2
    exit 2
    ;;
esac

if [ "$add" -eq 0 ] && [ -e "$table" ]; then
  echo "draw.sh: $table exists; rows are only ever added (draw.sh --add N)" >&2
  exit 1
fi
if [ "$add" -ne 0 ] && [ ! -e "$table" ]; then
  echo "draw.sh: no table to add to" >&2
  exit 1
fi

# Byte stream for shuf, the same for the same seed string on every machine.
seeded_bytes() {
  python3 -c '
import hashlib, signal, sys
signal.signal(signal.SIGPIPE, signal.SIG_DFL)
seed = sys.argv[1].encode()
out = sys.stdout.buffer
for block in range(1 << 15):
    out.write(hashlib.sha256(seed + b"/" + str(block).encode()).digest())
' "$1"
}

# Test per unit folder. The common blocks each have their own test.
test_for() {
  local file=$1
  case "$file" in
    rtl/common/da_skid.sv | rtl/common/da_fifo.sv) echo common_flow ;;
    rtl/common/da_secded_* | rtl/common/da_ecc_pair_* | rtl/common/da_prot_*) echo common_codec ;;
    rtl/common/da_ram_sp.sv) echo common_ram ;;
    rtl/common/da_line_store.sv) echo common_line_store ;;
    rtl/ctrl/*) echo test_ctrl ;;
    rtl/align/*) echo test_align ;;
    rtl/fe/*) echo test_fe ;;
    rtl/merge/*) echo test_merge ;;
    rtl/window/* | rtl/sdn/* | rtl/demosaic/* | rtl/ccm/*) echo test_spatial ;;
    rtl/tone/*) echo test_tone ;;
    rtl/out/*) echo test_out ;;
    *) echo tb-test ;;
  esac
}

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# CANDIDATES
python3 "$here/mutate.py" candidates "$repo" > "$work/candidates.tsv"

# Ids continue after the highest one ever given, so removed rows leave gaps.
draw=1
last_id=0
if [ "$add" -ne 0 ]; then
  draw=$(($(awk '/^# draw / { draws++ } END { print draws + 0 }' "$table") + 1))
  last_id=$(awk -F'\t' '/^M[0-9]+\t/ { id = substr($1, 2) + 0; if (id > last) last = id }
    END { print last + 0 }' "$table")
  awk -F'\t' '/^#/ { next } ++rows > 1 { print $2 "\t" $3 }' "$table" > "$work/taken.tsv"
  awk -F'\t' 'FILENAME == ARGV[1] { taken[$1 "\t" $2] = 1; next } !(($3 "\t" $4) in taken)' \
    "$work/taken.tsv" "$work/candidates.tsv" > "$work/free.tsv"
  mv "$work/free.tsv" "$work/candidates.tsv"
fi

total=$FIRST_DRAW
[ "$add" -ne 0 ] && total=$add
control_wanted=$(((total + 1) / 2))
data_wanted=$((total / 2))

# Rows already in the table count against the unit caps.
: > "$work/counts.tsv"
if [ "$add" -ne 0 ]; then
  awk -F'\t' '/^#/ { next } ++rows > 1 { split($2, part, "/"); print part[2] "\t" $4 }' \
    "$table" > "$work/counts.tsv"
fi

# DRAW
# Each kind is shuffled once, then walked in order, taking a line while its
# unit is under the cap. A second walk with the cap one higher fills the rest.
pick() {
  local kind=$1 wanted=$2
  awk -F'\t' -v kind="$kind" '$2 == kind' "$work/candidates.tsv" \
    | shuf --random-source=<(seeded_bytes "$SEED/draw $draw/$kind") > "$work/$kind.shuffled"
  awk -F'\t' -v wanted="$wanted" -v cap="$UNIT_CAP" -v kind="$kind" '
    FILENAME == ARGV[1] { if ($2 == kind) used[$1]++; next }
    { line[++lines] = $0; unit[lines] = $1 }
    END {
      for (pass = 0; pass < 2 && taken < wanted; pass++) {
        for (i = 1; i <= lines && taken < wanted; i++) {
          if (chosen[i] || used[unit[i]] >= cap + pass) continue
          chosen[i] = 1
          used[unit[i]]++
          taken++
          print line[i]
        }
      }
      if (taken < wanted) {
        printf "draw.sh: only %d of %d %s lines\n", taken, wanted, kind > "/dev/stderr"
        exit 1
      }
    }' "$work/counts.tsv" "$work/$kind.shuffled"
}

{
  pick control "$control_wanted"
  pick data "$data_wanted"
} | sort -t $'\t' -k3,3 -k4,4n > "$work/drawn.tsv"

# TABLE
if [ "$add" -eq 0 ]; then
  {
    echo "# Deliberate test bugs. Each row is a one-line fault in the RTL that run.sh applies to a"
    echo "# copy of the tree and runs against the test named in the row. No row is ever applied to"
    echo "# the tree itself. Rows are only added, by draw.sh --add, and a row is removed only when"
    echo "# its copy does not build or its line is gone."
    printf 'id\tfile\tline\tkind\told\tnew\ttest\n'
  } > "$table"
fi

echo "# draw $draw: seed \"$SEED/draw $draw\", $total rows" >> "$table"
number=$last_id
while IFS=$'\t' read -r _ kind file line old new _; do
  number=$((number + 1))
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$number" "$file" "$line" "$kind" "$old" "$new" \
    "$(test_for "$file")" >> "$table"
done < "$work/drawn.tsv"

echo "draw.sh: $total rows added to $table"
