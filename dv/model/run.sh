#!/bin/sh
# Check one Murphi model with rumur: run.sh MODEL.m [BUILD_DIR]
set -eu

model=$1
build=${2:-build/model}
name=$(basename "$model" .m)
limit=${MODEL_TIME_LIMIT:-300}

mkdir -p "$build"
rumur --output "$build/$name.c" "$model"
gcc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread

# The verifier exits non-zero on a violated property or deadlock. The timeout
# turns a run past the limit into a failure as well.
status=0
timeout "$limit" "$build/$name" >"$build/$name.log" 2>&1 || status=$?
if grep -q "error trace" "$build/$name.log"; then
  sed -n '/error trace/,$p' "$build/$name.log"
else
  sed -n '/^Status:/,$p' "$build/$name.log"
fi

if [ "$status" -eq 124 ]; then
  echo "$name: FAIL, no result within $limit s" >&2
  exit 1
fi
if [ "$status" -ne 0 ] || ! grep -q "No error found" "$build/$name.log"; then
  echo "$name: FAIL" >&2
  exit 1
fi
echo "$name: PASS"
