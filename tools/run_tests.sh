#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run a test list in the simulator and summarize
# ============================================================================
set -euo pipefail

KNOWN=${KNOWN-dv/tests/known_issues.list}
POPPY=${POPPY:-poppy}

# ---------------------------------------------------------------- one test
run_one() {
  local kind=$1 out=$2 name=$3 seed=$4 flags=${5:-}
  local log=$out/$name.$seed.log
  local flist top args netlist
  if [ "$kind" = unit ]; then
    flist=dv/unit/$name.f; top=$name; args=()
  elif [ "$kind" = gate ]; then
    # GATE_FILES names the netlist and its cell models, run without delays
    flist=dv/gate/crw_gate_tb.f; top=crw_tb; args=("+TEST=$name" -nospecify)
    read -r -a netlist <<<"${GATE_FILES:?GATE_FILES is not set}"
    args+=("${netlist[@]}")
  else
    flist=dv/tb/crw_tb.f; top=crw_tb; args=("+TEST=$name")
  fi
  # A test marked random-start begins with every register of the design at a
  # random two-state value instead of X.
  if [ "$flags" = random-start ]; then
    args+=("--two-state=random:$seed" "--two-state-module" crw_top)
  fi
  local status=0
  timeout 1200 "$POPPY" sim -f "$flist" --top "$top" --seed "$seed" \
    --cache "$out/cache" "${args[@]}" >"$log" 2>&1 || status=$?
  if [ "$status" -eq 0 ] && grep -q "^$top: PASS" "$log" \
     && ! grep -qE "^$top: FAIL|Assertion failed|\\\$error|Error:|^(ERROR|FATAL): " "$log"; then
    echo "PASS $name $seed" >"$log.result"
  else
    echo "FAIL $name $seed (exit $status)" >"$log.result"
  fi
  cat "$log.result"
  grep -hE "MEASURE|model order:" "$log" || true
}
export -f run_one
export POPPY GATE_FILES

# ---------------------------------------------------------------- summary
if [ "$1" = summary ]; then
  out=$2
  pass=0; fail=0; known=0
  for r in "$out"/*.result; do
    [ -e "$r" ] || { echo "no test results in $out"; echo "0 passed, 1 failed"; exit 1; }
    read -r verdict name seed _ <"$r"
    if [ "$verdict" = PASS ]; then
      pass=$((pass + 1))
    elif [ -n "$KNOWN" ] && grep -qE "^$name( |$)" "$KNOWN" 2>/dev/null; then
      known=$((known + 1)); echo "known issue: $name $seed fails"
    else
      fail=$((fail + 1)); echo "failed: $name $seed"
    fi
  done
  echo "known issues failing (not counted): $known"
  echo "$pass passed, $fail failed"
  [ "$fail" -eq 0 ]
  exit
fi

# ---------------------------------------------------------------- list
kind=$1 list=$2 out=$3 jobs=$4
mkdir -p "$out/cache"
entries=$(grep -vE '^\s*(#|$)' "$list" 2>/dev/null || true)
[ -n "$entries" ] || { echo "test list $list is missing or empty"; exit 1; }
echo "$entries" | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1" "$2" "$3" "${4:-}"' "$kind" "$out"
