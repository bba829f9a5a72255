#!/usr/bin/env bash
# Line, branch and cover-point coverage of the regression runs on the coverage list
set -u
logs="$1"
out="$2"
root="${COC_ROOT:-$(pwd)}"
cd "$root"
list=dv/coverage/coverage.list
regression=dv/tests/regression.list
known=dv/tests/known_issues.list
mkdir -p "$out"
rm -f "$out/merged.dat" "$out/report.txt"

# The default benches of the regression are built with coverage, so each test
# of the list is taken from the regression's run of it. It must be there with
# the same bench and arguments, and a run without data fails the target. A
# failing test stops before it writes its data, so the known issues are left
# out and named.
normalized() {
  grep -v -E '^\s*(#|$)' "$1" | awk '{$1 = $1; print}'
}
data=()
problems=0
while read -r name bench rest; do
  if grep -q -E "^${name}(\s|$)" "$known"; then
    echo "coverage: $name left out, a known issue"
    continue
  fi
  if ! normalized "$regression" | grep -q -x -F "$name $bench $rest"; then
    echo "FAIL $name: not in the regression list with the same bench and arguments"
    problems=1
  elif [ "${bench%_default}" = "$bench" ]; then
    echo "FAIL $name: bench $bench is not built for coverage"
    problems=1
  elif [ ! -s "$logs/$name/coverage.dat" ]; then
    echo "FAIL $name: no coverage data"
    problems=1
  else
    data+=("$logs/$name/coverage.dat")
  fi
done < <(normalized "$list")
if [ "$problems" -ne 0 ] || [ "${#data[@]}" -eq 0 ]; then
  echo "coverage: a test of the list left no data"
  exit 1
fi
echo "coverage: data of ${#data[@]} regression runs"

verilator_coverage -write "$out/merged.dat" "${data[@]}" ||
  { echo "coverage: merge failed"; exit 1; }
python3 dv/coverage/report.py "$out/merged.dat" dv/coverage/exclusions.txt "$root/rtl" \
  dv/coverage/cover_points.txt \
  | tee "$out/report.txt"
exit "${PIPESTATUS[0]}"
