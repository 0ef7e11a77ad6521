#!/usr/bin/env bash
# Usage: pnr_unit.sh UNIT [STEP..]; steps are synth, flow, eq (all three by default).
set -u -o pipefail

unit="$1"
shift
steps="${*:-synth flow eq}"
threads="${NUM_CORES:-4}"
flow_home="${FLOW_HOME:?FLOW_HOME is not set}"
lib_dir="$flow_home/platforms/asap7/lib/NLDM"
work="$BUILD/pnr/$unit"

# UNITS OF DA_TOP
params=()
case "$unit" in
  regs)        top=da_regs ;;
  align)       top=da_align ;;
  fe)          top=da_fe ;;
  merge)       top=da_merge ;;
  tnr)         top=da_tnr ;;
  ref_dma)     top=da_ref_dma ;;
  sdn)         top=da_sdn ;;
  demosaic)    top=da_demosaic ;;
  ccm)         top=da_ccm ;;
  tone)        top=da_tone ;;
  stats)       top=da_stats ;;
  out)         top=da_out ;;
  out_timeout) top=da_axi_timeout; params=(-G MASTER=0 -G HAS_READ=0) ;;
  ref_timeout) top=da_axi_timeout; params=(-G MASTER=1 -G HAS_READ=1) ;;
  *) echo "unknown unit $unit" >&2; exit 1 ;;
esac
params+=(${UNIT_PARAMS:-})

cells="asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
       asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
       asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
macros="fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 fakeram7_64x21"
libs=()
for l in $cells; do libs+=(--lib "$lib_dir/$l"); done
for m in $macros; do libs+=(--lib "$lib_dir/$m.lib"); done

mkdir -p "$work"
times="$work/times.txt"
if [[ " $steps " == *" synth "* ]]; then
  : > "$times"
fi

stamp() {
  echo "$1 $(( $(date +%s) - $2 ))" >> "$times"
}

# SYNTHESIS of the unit alone, with the stages that guide the equivalence check
if [[ " $steps " == *" synth "* ]]; then
  start=$(date +%s)
  rm -rf "$work/syn" && mkdir -p "$work/syn"
  ( cd "$REPO" && gatesyn --top "$top" "${params[@]}" "${libs[@]}" \
      --sdc "$REPO/syn/unit.sdc" --same-polarity --threads "$threads" \
      --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
      --stages "$work/syn/stages" --stat "$work/syn/stat.txt" -o "$work/syn/$unit.v" \
      -f "$REPO/rtl/da_top.f" ) > "$work/syn/synth.log" 2>&1 \
    || { tail -n 30 "$work/syn/synth.log"; echo "$unit: synthesis failed" >&2; exit 1; }
  grep -o 'FLOW-040\] .*' "$work/syn/synth.log" | head -n 1
  grep -o 'the clock of [0-9]* ps is [^,;]*' "$work/syn/synth.log" | head -n 1
  stamp synth "$start"
fi

# LAYOUT: the stock flow from the synthesized netlist up to the final report
if [[ " $steps " == *" flow "* ]]; then
  start=$(date +%s)
  rm -rf "$work/flow"
  make -f "$flow_home/Makefile" DESIGN_CONFIG="$REPO/syn/unit_config.mk" \
    UNIT="$unit" UNIT_TOP="$top" UNIT_NETLIST="$work/syn/$unit.v" \
    WORK_HOME="$work/flow" OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$threads" \
    ${UNIT_FLOW_VARS:-} \
    "$work/flow/logs/asap7/$unit/base/6_report.log" > "$work/flow.log" 2>&1
  status=$?
  stamp flow "$start"
  if [ $status -ne 0 ]; then
    tail -n 30 "$work/flow.log"
    echo "$unit: layout flow failed" >&2
    exit 1
  fi
fi

# EQUIVALENCE of the routed netlist and the RTL
if [[ " $steps " == *" eq "* ]]; then
  start=$(date +%s)
  eq="$(realpath -m "$work/eq")"
  rm -rf "$eq" && mkdir -p "$eq/in"
  cp "$work/flow/results/asap7/$unit/base/6_final.v" "$eq/in/net.v" || exit 1
  cp -r "$work/syn/stages" "$eq/in/st"
  ( cd "$REPO" && gatesyn ref --top "$top" "${params[@]}" "${libs[@]}" \
      --findings "$eq/in/findings.txt" -o "$eq/in/ref.v" -f "$REPO/rtl/da_top.f" ) \
    > "$eq/ref.log" 2>&1 || { tail -n 20 "$eq/ref.log"; echo "$unit: reference failed" >&2; exit 1; }

  # UNDEFINED VALUES OF THE RTL
  # A read past the end, an undriven net, a z or a case that can match nothing fails the
  # check before it starts. The x constants left in the reference (the hold arm of a register
  # with an enable, the fill of a shifted part-select) stay free, so the netlist has to agree
  # for every value they may take.
  undefined="$(grep -E '^(x|z|undriven|full_case|parallel_case)\b' "$eq/in/findings.txt" \
    | grep -v -E '^x Const in ' || true)"
  if [ -n "$undefined" ]; then
    echo "$undefined"
    echo "equivalence undefined" > "$eq/result.txt"
    stamp eq "$start"
    echo "$unit: the RTL leaves values undefined" >&2
    exit 1
  fi

  lib_list=""
  for l in $cells; do lib_list+="'$lib_dir/$l', "; done
  for m in $macros; do lib_list+="'$lib_dir/$m.lib', "; done
  cat > "$eq/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/st']
threads: $threads
budget_wall_s: ${EQ_BUDGET_S:-2400}
report_json: 'report.json'
JOB
  ( cd "$eq" && eqcheck --config job.yaml ) > "$eq/eq.log" 2>&1
  status=$?
  echo "equivalence $status" > "$eq/result.txt"
  stamp eq "$start"
  tail -n 3 "$eq/eq.log"
  if [ $status -ne 0 ]; then
    echo "$unit: equivalence check ended with $status" >&2
    exit 1
  fi
fi
