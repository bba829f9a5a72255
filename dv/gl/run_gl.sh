#!/usr/bin/env bash
# Gate-level test of one coc_top netlist in Icarus
set -euo pipefail

fail() {
  echo "run_gl: $*" >&2
  exit 1
}

[ $# -eq 3 ] || fail "usage: run_gl.sh NETLIST OUTPUT_FOLDER 'NumSubch S NumNibbles N NumRanks R CodeWidth C'"
netlist=$1
out=$2
read -r -a params <<< "$3"
[ ${#params[@]} -eq 8 ] || fail "expected four parameter names and values, got '$3'"
[ -s "$netlist" ] || fail "netlist $netlist is missing or empty"
root=$(cd "$(dirname "$0")/../.." && pwd)
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
for tool in iverilog vvp; do
  command -v $tool > /dev/null || fail "$tool not found"
done
mkdir -p "$out"

# Port widths of the flat netlist
width() {
  local found
  found=$(grep -oE "(input|output) +\[[0-9]+:0\] +$1;" "$netlist" | grep -oE '\[[0-9]+' | tr -d '[' || true)
  if [ -n "$found" ]; then
    echo $((found + 1))
  elif grep -qE "(input|output) +$1;" "$netlist"; then
    echo 1
  else
    fail "port $1 not found in $netlist"
  fi
}

defines=()
for ((i = 0; i < 8; i += 2)); do
  defines+=(-Pcoc_gl_tb.${params[i]}=${params[i + 1]})
done
defines+=(-Pcoc_gl_tb.RdDataWidth=$(width rd_data_i))
defines+=(-Pcoc_gl_tb.PdWidth=$(width pd_early_i))
defines+=(-Pcoc_gl_tb.CmdWidth=$(width cmd_o))
defines+=(-Pcoc_gl_tb.WdataWidth=$(width cmd_wdata_o))
defines+=(-Pcoc_gl_tb.DlyWidth=$(width dly_write_o))

models=("$cells"/*RVT*.v "$cells/empty.v")
[ -f "${models[0]}" ] || fail "no RVT cell models in $cells"

iverilog -g2012 -o "$out/coc_gl.vvp" -s coc_gl_tb "${defines[@]}" \
  "$root/rtl/coc_pkg.sv" "$root/dv/gl/coc_gl_tb.sv" "$root/dv/gl/coc_gl_macros.v" "${models[@]}" "$netlist" \
  > "$out/compile.log" 2>&1 || { tail -20 "$out/compile.log"; fail "compile failed"; }

# A run without its result line fails as well
vvp -n "$out/coc_gl.vvp" > "$out/run.log" 2>&1 || true
grep '^gl: ' "$out/run.log" || true
grep -q '^gl: PASS' "$out/run.log" || fail "gate-level test failed, see $out/run.log"
