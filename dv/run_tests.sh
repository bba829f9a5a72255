#!/usr/bin/env bash
# Runs the regression list in parallel, or counts the results of the last run
set -u
mode="$1"
build="$2"
list="$3"
known="${4:-}"
jobs="${JOBS:-$(nproc)}"
logs="$build/logs"
results="$logs/results.txt"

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

  # Each test writes its model files and its coverage data in a folder of its
  # own, because two runs of one test with different arguments would
  # otherwise share a file name
  rm -rf "${logs:?}/$name"
  mkdir -p "$logs/$name"
  local start=$SECONDS
  timeout 600 "$bin" "$@" +log_dir="$logs/$name" +verilator+coverage+file+"$logs/$name/coverage.dat" \
    > "$log" 2>&1
  local rc=$?
  local seconds=$((SECONDS - start))
  if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$log" && ! grep -q '^TEST FAILED' "$log"; then
    echo "PASS $name in $seconds s"
  else
    local why
    why=$(grep -m1 -E '^TEST FAILED|%Error|Assertion failed|assertion .* failed' "$log" | cut -c1-200)
    [ $rc -eq 124 ] && why="wall-clock time-out"
    echo "FAIL $name: ${why:-exit code $rc, no result line} (after $seconds s)"
  fi
}
export -f run_one

tests() {
  grep -v -E '^\s*(#|$)' "$list"
}

case "$mode" in
  run)
    mkdir -p "$logs"
    rm -f "$results"
    tests | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$@"' "$build" "$logs" > "$results.part"
    sort -o "$results" "$results.part"
    rm -f "$results.part"
    echo "$(wc -l < "$results") tests run, $(grep -c '^PASS' "$results") passed"
    ;;
  count)
    if [ ! -s "$results" ]; then
      echo "no results in $results, the regression did not run"
      exit 1
    fi
    cat "$results"

    # A test of the list without exactly one result line counts as failed
    failed=0
    for name in $(tests | awk '{print $1}'); do
      found=$(grep -c -E "^(PASS|FAIL) $name( |:)" "$results")
      if [ "$found" -ne 1 ]; then
        echo "FAIL $name: $found result lines"
        failed=$((failed + 1))
      fi
    done

    passed=0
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
    ;;
  *)
    echo "usage: $0 run|count <build folder> <test list> [known issues]" >&2
    exit 2
    ;;
esac
