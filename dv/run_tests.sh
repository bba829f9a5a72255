#!/usr/bin/env bash
# Runs the regression list in parallel and prints the closing count
set -u
build="$1"
list="$2"
known="$3"
jobs="${JOBS:-$(nproc)}"
logs="$build/logs"
mkdir -p "$logs"

run_one() {
  local build="$1" logs="$2" name="$3" bench="$4"
  shift 4
  local bin
  case "$bench" in
    top_*) bin="$build/$bench/Vcoc_tb_top" ;;
    eye_*) bin="$build/$bench/Vcoc_eye_tb" ;;
    cmp_*) bin="$build/$bench/Vcoc_cmp_tb" ;;
    sched_*) bin="$build/$bench/Vcoc_sched_tb" ;;
    track_*) bin="$build/$bench/Vcoc_track_tb" ;;
    *) echo "FAIL $name: unknown bench $bench"; return ;;
  esac
  local log="$logs/$name.log"
  if [ ! -x "$bin" ]; then
    echo "FAIL $name: no binary $bin"
    return
  fi
  # Each test writes its model files in a folder of its own, because two runs
  # of one test with different arguments would otherwise share a file name
  mkdir -p "$logs/$name"
  timeout 600 "$bin" "$@" +log_dir="$logs/$name" > "$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$log" && ! grep -q '^TEST FAILED' "$log"; then
    echo "PASS $name"
  else
    local why
    why=$(grep -m1 -E '^TEST FAILED|%Error|Assertion failed|assertion .* failed' "$log" | cut -c1-200)
    [ $rc -eq 124 ] && why="wall-clock time-out"
    echo "FAIL $name: ${why:-exit code $rc, no result line}"
  fi
}
export -f run_one

results="$logs/results.txt"
grep -v -E '^\s*(#|$)' "$list" |
  xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$@"' "$build" "$logs" > "$results"
sort -o "$results" "$results"
cat "$results"

passed=0
failed=0
known_failed=0
while read -r status name rest; do
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
  elif grep -q -E "^${name%:}(\s|$)" "$known" 2>/dev/null; then
    known_failed=$((known_failed + 1))
    echo "known issue, listed and still failing: ${name%:} $rest"
  else
    failed=$((failed + 1))
  fi
done < "$results"

echo "$known_failed listed known issues failed, not counted below"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
