#!/usr/bin/env bash
# Layout of one coc_top build on ASAP7, whole or unit by unit, with the
# sign-off checks and the gate-level test
set -euo pipefail

fail() {
  echo "run_pnr: $*" >&2
  exit 1
}

[ $# -eq 4 ] || fail "usage: run_pnr.sh BUILD_FOLDER BUILD_NAME 'S N R C' 'top | UNIT...'"
mkdir -p "$1"
build=$(cd "$1" && pwd)
name=$2
read -r -a values <<< "$3"
[ ${#values[@]} -eq 4 ] || fail "expected four build parameters, got '$3'"
read -r -a units <<< "$4"
[ ${#units[@]} -ge 1 ] || fail "no unit to lay out"
names=(NumSubch NumNibbles NumRanks CodeWidth)
params="NumSubch ${values[0]} NumNibbles ${values[1]} NumRanks ${values[2]} CodeWidth ${values[3]}"
parallel=${PNR_PARALLEL:-2}
export COC_ROOT=${COC_ROOT:-$(cd "$(dirname "$0")/.." && pwd)}
export TMPDIR=/tmp
[ "${TERM:-dumb}" != dumb ] || export TERM=xterm
[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || fail "FLOW_HOME does not point at the flow"
for tool in make yosys openroad klayout iverilog vvp python3; do
  command -v $tool > /dev/null || fail "$tool not found"
done

# flow VARIANT MODULE PARAMETERS TARGET...
flow() {
  local variant=$1 module=$2 module_params=$3
  shift 3
  make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$COC_ROOT/syn/pnr.mk" \
    WORK_HOME="$build" FLOW_VARIANT="$variant" COC_UNIT="$module" \
    COC_TOP_PARAMS="$module_params" "$@"
}
results() {
  echo "$build/results/asap7/coc/$1"
}

# Variant and parameters of each unit, only those the unit declares
variants=()
declare -A modules module_params
for unit in "${units[@]}"; do
  if [ "$unit" = top ]; then
    variant=$name
    modules[$variant]=coc_top
    module_params[$variant]=$params
  else
    source_file=$COC_ROOT/rtl/coc_$unit.sv
    [ -f "$source_file" ] || fail "no unit $unit"
    variant=${name}_$unit
    modules[$variant]=coc_$unit
    module_params[$variant]=""
    for i in 0 1 2 3; do
      if grep -qE "^ *parameter int unsigned ${names[i]}\b" "$source_file"; then
        module_params[$variant]+="${module_params[$variant]:+ }${names[i]} ${values[i]}"
      fi
    done
  fi
  variants+=("$variant")
done

# Whole build, synthesized, and its gate-level test
# A finished flow step is reused, so a second call only repeats the checks.
echo "synthesis: $name build ($params), logs in $build"
flow "$name" coc_top "$params" synth > "$build/synth_$name.log" 2>&1 \
  || fail "synthesis failed, see $build/synth_$name.log"
status=0
"$COC_ROOT/dv/gl/run_gl.sh" "$(results "$name")/1_2_yosys.v" "$build/gl_${name}_synth" "$params" \
  || status=1

libs() {
  flow "$name" coc_top "$params" "print-$1" | sed -n "s/^$1: //p"
}
wc_libs=$(libs WC_LIB_FILES)
bc_libs=$(libs BC_LIB_FILES)
[ -n "$wc_libs" ] && [ -n "$bc_libs" ] || fail "corner liberty lists are empty"

# layout VARIANT
# The summary is written only by a finished flow and its checks, so the
# report finds no summary for a unit that failed on the way.
layout() {
  local variant=$1
  local module=${modules[$variant]}
  local logs=$build/logs/asap7/coc/$variant
  local summary=$build/pnr_$variant.summary
  local start drc
  rm -f "$summary" "$summary.tmp"
  echo "layout: $module (${module_params[$variant]}), logs in $logs"
  start=$(date +%s)
  flow "$variant" "$module" "${module_params[$variant]}" finish > "$build/flow_$variant.log" 2>&1 \
    || { echo "run_pnr: flow of $module failed, see $build/flow_$variant.log" >&2; return 1; }
  echo "layout: $module took $(( ($(date +%s) - start) / 60 )) minutes in this call"

  # Router violations, from the detailed router's metrics
  drc=$(python3 -c 'import json, sys
print(json.load(open(sys.argv[1]))["detailedroute__route__drc_errors"])' "$logs/5_2_route.json") \
    || { echo "run_pnr: no DRC count in $logs/5_2_route.json" >&2; return 1; }

  # Cells, unrouted nets and slack at both corners
  COC_RESULTS=$(results "$variant") COC_WC_LIBS=$wc_libs COC_BC_LIBS=$bc_libs \
    COC_SUMMARY=$summary.tmp openroad -no_init -no_splash -exit "$COC_ROOT/syn/pnr_check.tcl" \
    > "$build/pnr_check_$variant.log" 2>&1 \
    || { echo "run_pnr: checks of $module failed, see $build/pnr_check_$variant.log" >&2; return 1; }
  echo "route_drc_errors $drc" >> "$summary.tmp"
  mv "$summary.tmp" "$summary"

  if [ "$module" = coc_top ]; then
    "$COC_ROOT/dv/gl/run_gl.sh" "$(results "$variant")/6_final.v" "$build/gl_${name}_final" "$params" \
      || return 1
  fi
}

# Layout, a few units at a time
running=0
for variant in "${variants[@]}"; do
  if [ $running -ge "$parallel" ]; then
    wait -n || status=1
    running=$((running - 1))
  fi
  layout "$variant" &
  running=$((running + 1))
done
while [ $running -gt 0 ]; do
  wait -n || status=1
  running=$((running - 1))
done

# Every unit's figures against the sign-off rules
"$COC_ROOT/syn/pnr_report.sh" "$build" "${variants[@]}" || status=1

[ $status -eq 0 ] || fail "the $name build fails sign-off"
echo "run_pnr: $name build passes"
