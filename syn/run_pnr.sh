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

# layout VARIANT MODULE PARAMETERS
layout() {
  local variant=$1 module=$2 module_params=$3
  local logs=$build/logs/asap7/coc/$variant
  local summary=$build/pnr_$variant.summary
  local start
  rm -f "$summary"
  echo "layout: $module ($module_params), logs in $logs"
  start=$(date +%s)
  flow "$variant" "$module" "$module_params" finish > "$build/flow_$variant.log" 2>&1 \
    || { echo "run_pnr: flow of $module failed, see $build/flow_$variant.log" >&2; return 1; }
  echo "layout: $module took $(( ($(date +%s) - start) / 60 )) minutes in this call"

  # Router violations, from the detailed router's metrics
  local route_json=$logs/5_2_route.json drc
  drc=$(python3 -c 'import json, sys
print(json.load(open(sys.argv[1]))["detailedroute__route__drc_errors"])' "$route_json") \
    || { echo "run_pnr: no DRC count in $route_json" >&2; return 1; }

  # Cells, unrouted nets and slack at both corners
  COC_RESULTS=$(results "$variant") COC_WC_LIBS=$wc_libs COC_BC_LIBS=$bc_libs \
    COC_SUMMARY=$summary openroad -no_init -no_splash -exit "$COC_ROOT/syn/pnr_check.tcl" \
    > "$build/pnr_check_$variant.log" 2>&1 \
    || { echo "run_pnr: checks of $module failed, see $build/pnr_check_$variant.log" >&2; return 1; }
  echo "route_drc_errors $drc" >> "$summary"
  sed "s/^/$variant: /" "$summary"

  local verdict=0 key found
  for key in cells macros area_um2 utilization_percent unrouted_nets route_drc_errors \
    setup_wc_slack_ps hold_wc_slack_ps setup_bc_slack_ps hold_bc_slack_ps; do
    found=$(sed -n "s/^$key //p" "$summary")
    if [ -z "$found" ]; then
      echo "run_pnr: $summary has no $key line" >&2
      verdict=1
    elif [[ $key == unrouted_nets || $key == route_drc_errors ]] && [ "$found" != 0 ]; then
      echo "run_pnr: $module has $key $found" >&2
      verdict=1
    elif [[ $key == *_slack_ps ]] && ! awk -v slack="$found" 'BEGIN { exit !(slack >= 0) }'; then
      echo "run_pnr: $module has $key $found" >&2
      verdict=1
    fi
  done
  return $verdict
}

# Layout, whole or unit by unit
for unit in "${units[@]}"; do
  if [ "$unit" = top ]; then
    layout "$name" coc_top "$params" || status=1
    "$COC_ROOT/dv/gl/run_gl.sh" "$(results "$name")/6_final.v" "$build/gl_${name}_final" "$params" \
      || status=1
    continue
  fi
  source_file=$COC_ROOT/rtl/coc_$unit.sv
  [ -f "$source_file" ] || fail "no unit $unit"
  # Only the build parameters that the unit declares
  unit_params=""
  for i in 0 1 2 3; do
    if grep -qE "^ *parameter int unsigned ${names[i]}\b" "$source_file"; then
      unit_params+="${unit_params:+ }${names[i]} ${values[i]}"
    fi
  done
  layout "${name}_$unit" "coc_$unit" "$unit_params" || status=1
done

[ $status -eq 0 ] || fail "the $name build fails sign-off"
echo "run_pnr: $name build passes"
