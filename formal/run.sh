#!/usr/bin/env bash
# ============================================================================
# run.sh : run every proof and summarize
# ============================================================================
set -uo pipefail

# ---------------------------------------------------------------- arguments
out=${1:-build/formal}
jobs=${JOBS:-$(nproc)}
limit=${FORMAL_TIMEOUT:-540}

here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)

command -v sby >/dev/null || { echo "formal: sby not found"; echo "0 passed, 1 failed"; exit 1; }

# ---------------------------------------------------------------- proof list
# One proof is one task of one .sby file.
proofs=()
for sby in "$here"/*.sby; do
  [ -e "$sby" ] || continue
  unit=$(basename "$sby" .sby)
  tasks=$(awk '/^\[tasks\]/{on=1; next} /^\[/{on=0} on && NF {print $1}' "$sby")
  for task in $tasks; do
    proofs+=("$unit:$task")
  done
done
[ ${#proofs[@]} -gt 0 ] || { echo "formal: no proofs found"; echo "0 passed, 1 failed"; exit 1; }

# ---------------------------------------------------------------- run
# sby resolves the [files] paths from the folder of the .sby file.
run_one() {
  local unit=${1%%:*} task=${1##*:}
  cd "$here" || exit 1
  timeout "$limit" sby -f -d "$out/${unit}_$task" "$unit.sby" "$task" \
    >"$out/${unit}_$task.log" 2>&1
  echo $? >"$out/${unit}_$task.rc"
}
export -f run_one
export here out limit

printf '%s\n' "${proofs[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one {}'

# ---------------------------------------------------------------- summary
# The depth is read from the task's options: a k-induction proof gives its
# induction length, PDR gives no bound, and a bounded check gives its depth.
option() {
  awk -v task="$3" -v key="$2" '
    /^\[options\]/{on=1; next} /^\[/{on=0}
    on && NF >= 2 {
      name=$1; value=$2
      if (name ~ /:$/) { if (name != task ":") next; name=$2; value=$3 }
      if (name == key) print value
    }' "$1" | tail -1
}

pass=0
fail=0
for proof in "${proofs[@]}"; do
  unit=${proof%%:*}
  task=${proof##*:}
  sby="$here/$unit.sby"
  dir="$out/${unit}_$task"
  mode=$(option "$sby" mode "$task")
  depth=$(option "$sby" depth "$task")
  # With several engines the first to finish decides, so the scope follows
  # the engine named in the summary.
  engine=$(grep -ho 'summary: engine_[0-9]* ([a-z]* [a-z0-9]*) returned [A-Za-z]*' \
           "$out/${unit}_$task.log" 2>/dev/null | grep -i 'pass' | head -1 | sed 's/.*(\(.*\)).*/\1/')
  case "$mode:$engine" in
    prove:"abc pdr") scope="unbounded (PDR)" ;;
    prove:*)         scope="k-induction, depth ${depth:-20}" ;;
    bmc:*)           scope="bounded, depth ${depth:-20}" ;;
    *)               scope="mode $mode" ;;
  esac

  status=$(cat "$dir/status" 2>/dev/null | awk '{print $1}')
  rc=$(cat "$out/${unit}_$task.rc" 2>/dev/null || echo 1)
  if [ "$rc" = 124 ]; then
    status=TIMEOUT
  fi
  [ -n "$status" ] || status=ERROR

  if [ "$status" = PASS ] && [ "$rc" = 0 ]; then
    pass=$((pass + 1))
    printf '%-10s %-6s PASS     %s\n' "$unit" "$task" "$scope"
  else
    fail=$((fail + 1))
    detail=$(grep -ho 'failed assertion [^ ]* at [^ ]* step [0-9]*' "$out/${unit}_$task.log" \
             | sed 's/failed assertion [^.]*\.//; s/\\//' | head -3 | paste -sd ';' -)
    [ -n "$detail" ] || detail=$(grep -h 'failed assertion' "$out/${unit}_$task.log" \
             | sed 's/.*failed assertion [^.]*\.//; s/\\//' | head -3 | paste -sd ';' -)
    # A bounded check that ran out of time states the last depth it cleared.
    reached=$( { grep -ho 'Checking assertions in step [0-9]*' "$out/${unit}_$task.log" \
                   | awk '{print $NF - 1}'
                 grep -hoE 'engine_[0-9]+: [0-9]+ \+ :' "$out/${unit}_$task.log" \
                   | awk '{print $2}'; } | sort -n | tail -1)
    [ "$status" = TIMEOUT ] && [ -n "$reached" ] && detail="cleared depth $reached"
    printf '%-10s %-6s %-8s %s %s\n' "$unit" "$task" "$status" "$scope" "${detail:+($detail)}"
  fi
done

echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
