#!/usr/bin/env bash
# Run every formal proof into the given build folder; fail unless each passes
set -u

if [ $# -ne 1 ]; then
  echo "usage: $0 <build folder>" >&2
  exit 2
fi

here=$(cd "$(dirname "$0")" && pwd)
build=$(mkdir -p "$1" && cd "$1" && pwd)
export COC_ROOT=${COC_ROOT:-$(cd "$here/../.." && pwd)}
export TMPDIR=/tmp

# The proofs are independent, so they run side by side, at most one per two
# cores, because the pdr engine slows down badly when the cores are shared.
cd "$here"
jobs=$(( $(nproc) / 2 ))
[ "$jobs" -ge 1 ] || jobs=1
prove() {
  local name=${1%.sby}
  local start
  start=$(date +%s)
  sby -f -d "$build/$name" "$1" > "$build/$name.log" 2>&1
  echo $(( $(date +%s) - start )) > "$build/$name.seconds"
}
export -f prove
export build
ls *.sby | xargs -P "$jobs" -I{} bash -c 'prove {}'

failed=0
for file in *.sby; do
  name=${file%.sby}
  status=$(awk '{print $1}' "$build/$name/status" 2>/dev/null)
  echo "$name: ${status:-ERROR} in $(cat "$build/$name.seconds" 2>/dev/null || echo '?') s"
  if [ "$status" != "PASS" ]; then
    tail -n 5 "$build/$name.log"
    failed=1
  fi
done

exit $failed
