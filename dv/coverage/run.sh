#!/usr/bin/env bash
# Line and branch coverage of the RTL over the coverage list, merged and reported
set -u
out="$1"
root="${COC_ROOT:-$(pwd)}"
jobs="${JOBS:-2}"
flags="${VL_FLAGS:?VL_FLAGS not set}"
list="$root/dv/coverage/coverage.list"
mkdir -p "$out/data" "$out/logs"
rm -f "$out"/data/*.dat

# Benches of the default build, each in its own folder
build() {
  local bench="$1" top="$2" files="$3"
  if [ -x "$out/$bench/V$top" ] &&
     [ -z "$(find rtl dv -name '*.sv*' -newer "$out/$bench/V$top" | head -1)" ]; then
    echo "coverage build: $bench up to date"
    return
  fi
  echo "coverage build: $bench"
  verilator $flags --coverage-line --coverage-user $files --top-module "$top" \
    -Mdir "$out/$bench" -o "V$top" > "$out/$bench.build.log" 2>&1 ||
    { tail -20 "$out/$bench.build.log"; echo "coverage: build of $bench failed"; exit 1; }
}
# The benches build side by side. The top-level bench is the longest, so
# it keeps every build job and the unit benches take one each.
cd "$root"
build top_default coc_tb_top "-f rtl/coc.f -f dv/tb/tb.f" > "$out/build_top.txt" &
pids=($!)
flags="${flags/--build-jobs [0-9]*/--build-jobs 1}"
for unit in eye cmp sched track; do
  build "${unit}_default" "coc_${unit}_tb" "-f dv/unit/${unit}_tb.f" > "$out/build_$unit.txt" &
  pids+=($!)
done
failed=0
for pid in "${pids[@]}"; do wait "$pid" || failed=1; done
cat "$out"/build_*.txt
[ "$failed" -eq 0 ] || { echo "coverage: a bench build failed"; exit 1; }

# Tests of the list, one coverage file each. A failing test stops before it writes its
# data, so the known issues are left out and named.
run_one() {
  local out="$1" name="$2" bench="$3"
  shift 3
  local bin
  case "$bench" in
    top_default) bin="$out/top_default/Vcoc_tb_top" ;;
    *_default) bin="$out/$bench/Vcoc_${bench%_default}_tb" ;;
    *) echo "FAIL $name: bench $bench is not built for coverage"; return ;;
  esac
  mkdir -p "$out/logs/$name"
  timeout 900 "$bin" "$@" +log_dir="$out/logs/$name" +verilator+coverage+file+"$out/data/$name.dat" \
    > "$out/logs/$name.log" 2>&1
  if [ -s "$out/data/$name.dat" ]; then echo "RAN $name"; else echo "FAIL $name: no coverage data"; fi
}
export -f run_one
known="$root/dv/tests/known_issues.list"
grep -v -E '^\s*(#|$)' "$list" | while read -r name rest; do
  if grep -q -E "^${name}(\s|$)" "$known"; then
    echo "coverage: $name left out, a known issue" >&2
  else
    echo "$name $rest"
  fi
done |
  xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$@"' "$out" > "$out/runs.txt"
cat "$out/runs.txt"
if grep -q '^FAIL' "$out/runs.txt"; then echo "coverage: a test left no data"; exit 1; fi

verilator_coverage -write "$out/merged.dat" "$out"/data/*.dat ||
  { echo "coverage: merge failed"; exit 1; }
python3 dv/coverage/report.py "$out/merged.dat" dv/coverage/exclusions.txt "$root/rtl" \
  dv/coverage/cover_points.txt \
  | tee "$out/report.txt"
exit "${PIPESTATUS[0]}"
