#!/usr/bin/env bash
# ============================================================================
# run.sh : generate, build and check the protocol models
# ============================================================================
set -eu

if [ "$#" -ne 1 ]; then
  echo "usage: $0 BUILD_DIR" >&2
  exit 2
fi

model_dir=$(cd "$(dirname "$0")" && pwd)
build_dir=$1
time_limit=300
mkdir -p "$build_dir"

for tool in rumur cc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "model: $tool not found" >&2
    exit 1
  fi
done

failed=0
for model in crw_protocol crw_pipeline crw_fill; do
  source_file=$model_dir/$model.m
  c_file=$build_dir/$model.c
  binary=$build_dir/$model
  log=$build_dir/$model.log
  rm -f "$c_file" "$binary" "$log"

  # generate and compile
  rumur --deadlock-detection off --output "$c_file" "$source_file"
  cc -std=gnu11 -O2 -mcx16 -o "$binary" "$c_file" -lpthread

  # check, with the time limit the models are sized for
  start=$(date +%s)
  status=0
  timeout "$time_limit" "$binary" > "$log" 2>&1 || status=$?
  seconds=$(( $(date +%s) - start ))

  summary=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$log" | tail -n 1 | sed -e 's/^[[:space:]]*//' -e 's/\.$//')
  if [ "$status" -eq 124 ]; then
    echo "model: $model FAILED, no result within ${time_limit} s (log $log)"
    failed=1
  elif [ "$status" -ne 0 ] || grep -q 'error(s) found' "$log" \
       || ! grep -q 'No error found' "$log" \
       || [ "$(grep -v '^[[:space:]]*$' "$log" | tail -n 1 | grep -c 'rules fired')" -ne 1 ]; then
    echo "model: $model FAILED, exit $status (log $log)"
    grep -A2 'error trace for' "$log" >&2 || true
    failed=1
  else
    echo "model: $model passed, $summary, ${seconds} s wall"
  fi
done

exit "$failed"
