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
seed=""
files=""
since=""
while [ "$#" -gt 0 ]; do
  case "$1" in
    --add)
      add=${2:?number of rows}
      shift 2
      ;;
    --seed)
      seed=${2:?seed string}
      shift 2
      ;;
    --files)
      files=${2:?file patterns}
      shift 2
      ;;
    --since)
      since=${2:?revision}
      shift 2
      ;;

    # A line that other edits only shifted keeps its row. Its text is never changed.
    --follow)
      exec python3 "$here/mutate.py" follow "$table" "$repo"
      ;;
    *)
      echo "usage: draw.sh [--add N [--seed TEXT] [--files \"PATTERN[:COUNT] ...\"] [--since REV] | --follow]" >&2
      exit 2
      ;;
  esac
done

if [ "$add" -eq 0 ] && [ -e "$table" ]; then
  echo "draw.sh: $table exists; rows are only ever added (draw.sh --add N)" >&2
  exit 1
fi
if [ "$add" -ne 0 ] && [ ! -e "$table" ]; then
  echo "draw.sh: no table to add to" >&2
  exit 1
fi
if [ "$add" -eq 0 ] && [ -n "$seed$files$since" ]; then
  echo "draw.sh: --seed, --files and --since go with --add" >&2
  exit 2
fi

# File groups, one per pattern, with the rows each must give when a count is set.
# Either every pattern has a count and the counts add up to N, or none has one.
groups=()
quotas=()
read -r -a entries <<< "$files"
for entry in "${entries[@]}"; do
  pattern=${entry%%:*}
  count=""
  [ "$pattern" != "$entry" ] && count=${entry#*:}
  if [ -n "$count" ] && ! [[ $count =~ ^[0-9]+$ ]]; then
    echo "draw.sh: bad count in $entry" >&2
    exit 2
  fi
  groups+=("$pattern")
  quotas+=("$count")
done
counted=0
quota_sum=0
for count in "${quotas[@]}"; do
  if [ -n "$count" ]; then
    counted=$((counted + 1))
    quota_sum=$((quota_sum + count))
  fi
done
if [ "$counted" -ne 0 ] && { [ "$counted" -ne "${#groups[@]}" ] || [ "$quota_sum" -ne "$add" ]; }; then
  echo "draw.sh: give a count to every pattern, adding up to $add, or to none" >&2
  exit 2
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

# Test per unit folder. The common blocks each have their own test, except the
# reference-word codec, which only the temporal denoiser both writes and reads.
test_for() {
  local file=$1
  case "$file" in
    rtl/common/da_skid.sv | rtl/common/da_fifo.sv) echo common_flow ;;
    rtl/common/da_secded_* | rtl/common/da_ecc_pair_* | rtl/common/da_prot_*) echo common_codec ;;
    rtl/common/da_ram_sp.sv) echo common_ram ;;
    rtl/common/da_line_store*.sv) echo common_line_store ;;
    rtl/common/da_sample_enc.sv | rtl/common/da_sample_dec.sv) echo common_sample_codec ;;
    rtl/common/da_ref_enc.sv | rtl/common/da_ref_dec.sv) echo test_tnr ;;
    rtl/common/da_axi_timeout.sv) echo common_axi_timeout ;;
    rtl/ctrl/*) echo test_ctrl ;;
    rtl/align/*) echo test_align ;;
    rtl/fe/*) echo test_fe ;;
    rtl/merge/*) echo test_merge ;;
    rtl/tnr/*) echo test_tnr ;;
    rtl/ref/*) echo test_ref ;;
    rtl/window/* | rtl/sdn/* | rtl/demosaic/* | rtl/ccm/*) echo test_spatial ;;
    rtl/tone/*) echo test_tone ;;
    rtl/stats/*) echo test_stats ;;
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

# With --since, only lines that were added or rewritten after that revision take part.
if [ -n "$since" ]; then
  git -C "$repo" rev-parse --verify --quiet "$since^{commit}" > /dev/null || {
    echo "draw.sh: no revision $since" >&2
    exit 2
  }
  git -C "$repo" diff --unified=0 "$since" -- rtl | awk '
    /^\+\+\+ b\// { file = substr($0, 7); next }
    /^@@/ {
      split($3, span, ",")
      first = substr(span[1], 2) + 0
      count = (2 in span) ? span[2] + 0 : 1
      for (i = 0; i < count; i++) print file "\t" first + i
    }' > "$work/changed.tsv"
  awk -F'\t' 'FILENAME == ARGV[1] { changed[$1 "\t" $2] = 1; next } (($3 "\t" $4) in changed)' \
    "$work/changed.tsv" "$work/candidates.tsv" > "$work/recent.tsv"
  mv "$work/recent.tsv" "$work/candidates.tsv"
fi

# Only lines of the given files take part, each tagged with its group in an eighth column.
if [ "${#groups[@]}" -gt 0 ]; then
  while IFS= read -r row; do
    IFS=$'\t' read -r _ _ file _ <<< "$row"
    for index in "${!groups[@]}"; do
      if [[ $file == ${groups[$index]} ]]; then
        printf '%s\t%s\n' "$row" "$((index + 1))"
        break
      fi
    done
  done < "$work/candidates.tsv" > "$work/grouped.tsv"
  mv "$work/grouped.tsv" "$work/candidates.tsv"
fi
draw_seed=${seed:-"$SEED/draw $draw"}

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
shuffle() {
  local kind=$1
  awk -F'\t' -v kind="$kind" '$2 == kind' "$work/candidates.tsv" \
    | shuf --random-source=<(seeded_bytes "$draw_seed/$kind") > "$work/$kind.shuffled"
}

pick() {
  local kind=$1 wanted=$2
  shuffle "$kind"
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

# With counts, each group gives its own count instead of the unit caps, the
# larger half control. A kind that runs short in a group is made up from the other.
pick_groups() {
  shuffle control
  shuffle data
  awk -F'\t' -v quotas="${quotas[*]}" -v patterns="${groups[*]}" '
    function take(kind, group, wanted,   i, got) {
      for (i = 1; i <= lines[kind] && got < wanted; i++) {
        if (chosen[kind, i] || group_of[kind, i] != group) continue
        chosen[kind, i] = 1
        got++
        print line[kind, i]
      }
      return got
    }
    { kind = (FILENAME == ARGV[1]) ? "control" : "data" }
    { lines[kind]++; line[kind, lines[kind]] = $0; group_of[kind, lines[kind]] = $8 }
    END {
      count = split(quotas, quota, " ")
      split(patterns, pattern, " ")
      for (group = 1; group <= count; group++) {
        control = int((quota[group] + 1) / 2)
        taken = take("control", group, control)
        taken += take("data", group, quota[group] - taken)
        taken += take("control", group, quota[group] - taken)
        if (taken < quota[group]) {
          printf "draw.sh: only %d of %d lines in %s\n", taken, quota[group], pattern[group] \
            > "/dev/stderr"
          failed = 1
        }
      }
      exit failed
    }' "$work/control.shuffled" "$work/data.shuffled"
}

if [ "$counted" -ne 0 ]; then
  pick_groups
else
  pick control "$control_wanted"
  pick data "$data_wanted"
fi | sort -t $'\t' -k3,3 -k4,4n > "$work/drawn.tsv"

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

drawn_from=""
for index in "${!groups[@]}"; do
  drawn_from+="${drawn_from:+, }${groups[$index]}${quotas[$index]:+ (${quotas[$index]})}"
done
echo "# draw $draw: seed \"$draw_seed\", $total rows${drawn_from:+ from $drawn_from}${since:+, lines changed since $(git -C "$repo" rev-parse --short "$since")}" >> "$table"
number=$last_id
while IFS=$'\t' read -r _ kind file line old new _; do
  number=$((number + 1))
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$number" "$file" "$line" "$kind" "$old" "$new" \
    "$(test_for "$file")" >> "$table"
done < "$work/drawn.tsv"

echo "draw.sh: $total rows added to $table"
