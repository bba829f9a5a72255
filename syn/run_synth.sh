#!/usr/bin/env bash
# Synthesis of the default coc_top build on ASAP7, then timing of the netlist
set -euo pipefail

fail() {
  echo "run_synth: $*" >&2
  exit 1
}

[ $# -eq 1 ] || fail "usage: run_synth.sh BUILD_FOLDER"
mkdir -p "$1"
build=$(cd "$1" && pwd)
export COC_ROOT=${COC_ROOT:-$(cd "$(dirname "$0")/.." && pwd)}
export TMPDIR=/tmp
[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || fail "FLOW_HOME does not point at the flow"
for tool in make yosys openroad sta; do
  command -v $tool > /dev/null || fail "$tool not found"
done

flow() {
  make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$COC_ROOT/syn/config.mk" \
    WORK_HOME="$build" "$@"
}

# Synthesis
# The flat netlist is the one layout starts from and carries the timing
# figures. The second run keeps each unit as a module for the area breakdown
# and to name the unit of every path.
echo "synthesis: flat and by unit, logs in $build"
flow FLOW_VARIANT=flat synth > "$build/synth_flat.log" 2>&1 &
flat_pid=$!
flow FLOW_VARIANT=units SYNTH_CANONICALIZE_TCL="$COC_ROOT/syn/keep_units.tcl" synth \
  > "$build/synth_units.log" 2>&1 &
units_pid=$!
flat_status=0
units_status=0
wait $flat_pid || flat_status=$?
wait $units_pid || units_status=$?
[ $flat_status -eq 0 ] || fail "flat synthesis failed, see $build/synth_flat.log"
[ $units_status -eq 0 ] || fail "synthesis by unit failed, see $build/synth_units.log"

# Timing
# Setup at the slow corner on both netlists, hold at the fast corner on the
# flat one, with the flow's own liberty lists.
libs() {
  flow FLOW_VARIANT=flat "print-$1" | sed -n "s/^$1: //p"
}
wc_libs=$(libs WC_LIB_FILES)
bc_libs=$(libs BC_LIB_FILES)
[ -n "$wc_libs" ] && [ -n "$bc_libs" ] || fail "corner liberty lists are empty"

netlist() {
  echo "$build/results/asap7/coc/$1/1_2_yosys.v"
}

sta_run() {
  local variant=$1 corner=$2 check=$3 libs=$4
  local report="$build/sta_${variant}_${corner}_$check"
  echo "timing: $variant netlist, $corner corner, $check delay"
  COC_NETLIST=$(netlist "$variant") COC_LIBS="$libs" COC_SDC="$COC_ROOT/syn/coc_top.sdc" \
    COC_REPORT="$report" COC_CHECK=$check \
    sta -no_init -no_splash -exit "$COC_ROOT/syn/sta.tcl" > "$report.log" 2>&1
}

pids=()
sta_run flat wc max "$wc_libs" &
pids+=($!)
sta_run flat bc min "$bc_libs" &
pids+=($!)
sta_run units wc max "$wc_libs" &
pids+=($!)
sta_status=0
for pid in "${pids[@]}"; do
  wait "$pid" || sta_status=1
done
[ $sta_status -eq 0 ] || fail "timing failed, see $build/sta_*.log"

# Report sections
for report in flat_wc_max flat_bc_min units_wc_max; do
  summary="$build/sta_$report.summary"
  [ -f "$summary" ] || fail "$summary missing"
  for key in worst_slack_ps total_negative_slack_ps violating_endpoints total end; do
    grep -q "^$key " "$summary" || grep -qx "$key" "$summary" || fail "$summary has no $key line"
  done
  for kind in internal from_inputs to_outputs; do
    grep -q "^kind $kind " "$summary" || fail "$summary has no worst $kind path"
  done
  for label in path internal; do
    [ "$(grep -c "^$label " "$summary")" -eq 10 ] || fail "$summary lacks the ten worst $label paths"
  done
  [ -s "$build/sta_$report.paths.rpt" ] || fail "path report of $report is empty"
  [ ! -s "$build/sta_$report.check_setup.rpt" ] || fail "constraint problems in $report, see its check_setup report"
done
grep -q "^unit u_" "$build/sta_units_wc_max.summary" || fail "no unit breakdown"
grep -q "^macro " "$build/sta_flat_wc_max.summary" || fail "no RAM macro in the netlist"

# Results
{
  echo "setup, slow corner: $(sed -n 's/^worst_slack_ps //p' "$build/sta_flat_wc_max.summary") ps worst," \
    "$(sed -n 's/^violating_endpoints //p' "$build/sta_flat_wc_max.summary") failing endpoints"
  echo "hold, fast corner, ideal clock: $(sed -n 's/^worst_slack_ps //p' "$build/sta_flat_bc_min.summary") ps worst," \
    "$(sed -n 's/^violating_endpoints //p' "$build/sta_flat_bc_min.summary") failing endpoints"
  echo "flat netlist: $(sed -n 's/^total //p' "$build/sta_flat_wc_max.summary")"
  echo
  echo "by unit:"
  sed -n 's/^unit //p' "$build/sta_units_wc_max.summary"
  echo
  echo "macros:"
  sed -n 's/^macro //p' "$build/sta_flat_wc_max.summary"
  echo
  echo "worst setup path of each kind, flat netlist:"
  sed -n 's/^kind //p' "$build/sta_flat_wc_max.summary"
  echo
  echo "worst setup paths, flat netlist:"
  grep '^path ' "$build/sta_flat_wc_max.summary"
  echo
  echo "worst setup paths between flops and macros, units kept:"
  grep '^internal ' "$build/sta_units_wc_max.summary"
} | tee "$build/synth_summary.txt"
