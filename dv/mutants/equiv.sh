#!/usr/bin/env bash
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
repo=${REPO:-$(cd "$here/../.." && pwd)}
build=${BUILD:-$repo/build}
table=$here/mutants.tsv

id=${1:?usage: equiv.sh ID}
row=$(awk -F'\t' -v id="$id" '!/^#/ && $1 == id' "$table")
if [ -z "$row" ]; then
  echo "equiv.sh: no row $id" >&2
  exit 2
fi
IFS=$'\t' read -r _ file line _ old new _ <<< "$row"
module=$(basename "$file" .sv)

# GOLD AND GATE SOURCES
work=$build/mutants/equiv/$id
rm -rf "$work"
mkdir -p "$work"
cp "$repo/$file" "$work/$module.sv"
if ! python3 "$here/mutate.py" apply "$work/$module.sv" "$line" "$old" "$new"; then
  echo "equiv.sh: $id: line gone" >&2
  exit 1
fi
python3 "$here/mutate.py" sources "$repo" > "$work/gold.f"

# RAM macros enter as empty modules, which the reader turns into black boxes.
for model in "$repo"/dv/ram/fakeram7_*.sv; do
  awk '/^module/ { open = 1 } open { print } open && /\);/ { print "endmodule"; exit }' "$model"
done > "$work/macros.sv"
echo "$work/macros.sv" >> "$work/gold.f"

awk -v original="$(cd "$repo" && pwd)/$file" -v mutant="$work/$module.sv" \
  '{ print ($0 == original) ? mutant : $0 }' "$work/gold.f" > "$work/gate.f"

# SEQUENTIAL PROOF UNDER A PROTOCOL
# A row with a harness in protocol/ is proved from reset by PDR. The harness
# drives the modules gold and gate with the same inputs, assumes the protocol
# and asserts that the outputs agree. Registers without a reset start at zero
# in both copies. Commands in protocol/ID.ys run on both copies before they are
# flattened, to cut out a submodule that the harness then stands in for.
# The harness is flattened and split into single-bit cells before the proof,
# so that registers which both copies load alike merge and PDR is left with
# those that differ. The unroll limit is raised for the tone unit's output
# buffer, whose SEC-DED decoder places each data bit with a loop over the
# codeword.
# PDR's time on one model varies from under two minutes to past the limit
# from run to run, so four PDR engines with different SAT seeds run side by
# side and the first to finish decides. Each engine's answer is a full proof.
harness=$here/protocol/$id.sv
if [ -f "$harness" ]; then
  cd "$work"
  cut=""
  [ -f "$here/protocol/$id.ys" ] && cut=$(cat "$here/protocol/$id.ys")
  for side in gold gate; do
    cat > "$side.ys" << SCRIPT
read_slang --keep-hierarchy --empty-blackboxes --unroll-limit=100000 -f $side.f --top $module
hierarchy -top $module
proc
$cut
flatten
opt_clean
setundef -zero -init
rename $module $side
write_rtlil $side.il
SCRIPT
    yosys -q -l "$side.log" "$side.ys" > /dev/null
  done
  cat > "$id.sby" << JOB
[options]
mode prove

[engines]
abc pdr
abc pdr -S 1
abc pdr -S 2
abc pdr -S 3

[script]
read_rtlil gold.il
read_rtlil gate.il
read_verilog -formal -sv $(basename "$harness")
prep -flatten -top harness
opt -keepdc
simplemap
opt -keepdc

[files]
$work/gold.il
$work/gate.il
$harness
JOB
  status=0
  sby -f "$id.sby" > sby.log 2>&1 || status=$?
  if [ "$status" -eq 0 ] && grep -q 'DONE (PASS' sby.log; then
    echo "$id: equivalent to the unmodified $module under the protocol of $(basename "$harness")"
    exit 0
  fi
  tail -n 3 sby.log
  echo "$id: not proved equivalent"
  exit 1
fi

# Registers are matched by name, so the proof covers the logic between them.
cat > "$work/$id.eqy" << JOB
[gold]
read_slang --empty-blackboxes -f $work/gold.f --top $module
prep -top $module

[gate]
read_slang --empty-blackboxes -f $work/gate.f --top $module
prep -top $module

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
JOB

# STOP AT THE FIRST DIFFERENCE
# The remaining partitions cannot make the proof succeed, so eqy is stopped
# as soon as one of them is shown to differ.
cd "$work"
: > eqy.log
setsid eqy -f "$id.eqy" > eqy.log 2>&1 &
job=$!
trap 'kill -- -"$job" 2> /dev/null || true' EXIT
trap 'exit 1' TERM INT
while kill -0 "$job" 2> /dev/null; do
  if grep -q 'partitions not equivalent' eqy.log; then
    kill -- -"$job" 2> /dev/null || true
    break
  fi
  sleep 5
done
status=0
wait "$job" || status=$?

if [ "$status" -eq 0 ] && grep -q 'DONE (PASS' eqy.log; then
  echo "$id: equivalent to the unmodified $module"
else
  grep -m 1 -E 'not equivalent|ERROR' eqy.log || tail -n 3 eqy.log
  echo "$id: not proved equivalent"
  exit 1
fi
