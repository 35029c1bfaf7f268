#!/usr/bin/env bash
# ============================================================================
# run_mutants.sh : apply mutant table rows to RTL copies and run their tests
# ============================================================================
# Usage: tools/run_mutants.sh [--update] [--jobs N] [ENABLED_FILE | UNIT... | all]
#
# Only rows of enabled units decide the exit status. Other units named on the
# command line run as a survey.
set -euo pipefail

POPPY=${POPPY:-poppy}
TABLE=${TABLE:-dv/mutants/mutants.tsv}
ENABLED=${ENABLED:-dv/mutants/enabled_units.txt}
OUT=${OUT:-build/mutants}
EQUIV=${EQUIV:-dv/mutants/equiv}
EQY_JOBS=${EQY_JOBS:-4}
UNIT_LIST=dv/tests/unit.list
TOP_LIST=dv/tests/tests.list
TOP_F=dv/tb/crw_tb.f
[ -e "$TOP_F" ] || TOP_F=dv/crw_tb.f

update=0
jobs=$(nproc)
selection=()
while [ $# -gt 0 ]; do
  case $1 in
    --update) update=1 ;;
    --jobs) jobs=$2; shift ;;
    *) selection+=("$1") ;;
  esac
  shift
done

for path in "$TABLE" "$UNIT_LIST" "$TOP_LIST" "$TOP_F"; do
  [ -s "$path" ] || { echo "missing input: $path"; echo "0 passed, 1 failed"; exit 1; }
done
command -v "$POPPY" >/dev/null || { echo "simulator $POPPY not found"; echo "0 passed, 1 failed"; exit 1; }

units_in() { grep -vE '^\s*(#|$)' "$1" | awk '{print $1}'; }

# ---------------------------------------------------------------- unit selection
enabled=$( [ -e "$ENABLED" ] && units_in "$ENABLED" || true )
if [ ${#selection[@]} -eq 0 ]; then
  [ -s "$ENABLED" ] || { echo "no enabled units in $ENABLED"; echo "0 passed, 1 failed"; exit 1; }
  selection=("$ENABLED")
fi
units=()
for item in "${selection[@]}"; do
  if [ "$item" = all ]; then
    units+=($(awk -F'\t' '/^M[0-9]+\t/ {print $2}' "$TABLE" | xargs -n1 basename | cut -d_ -f1-2 | sed 's/\.v$//' | sort -u))
  elif [ -f "$item" ]; then
    enabled=$(units_in "$item")
    units+=($enabled)
  else
    units+=("$item")
  fi
done

# ---------------------------------------------------------------- one simulation
# simulate KIND NAME SEED FLIST LOG LIMIT: prints pass, fail, timeout or build-error
simulate() {
  local kind=$1 name=$2 seed=$3 flist=$4 log=$5 limit=$6 top args=() status=0
  if [ "$kind" = unit ]; then top=$name; else top=crw_tb; args=("+TEST=$name"); fi
  # a test marked random-start begins from random two-state registers
  if awk -v n="$name" -v s="$seed" '$1 == n && $2 == s && $3 == "random-start" { found = 1 } END { exit !found }' "$TOP_LIST"; then
    args+=("--two-state=random:$seed" "--two-state-module" crw_top)
  fi
  if ! "$POPPY" sim -f "$flist" --top "$top" --lint-only >"$log.build" 2>&1; then
    echo build-error; return
  fi
  # A fault that fires an assertion every cycle slows the run by its output,
  # so the run ends at the 50th error, which the test has failed by then.
  # The compiled model is cached beside the log, so the tests of one row
  # build it once.
  timeout "$limit" "$POPPY" sim -f "$flist" --top "$top" --seed "$seed" --stop-after-errors 50 \
    --cache "$(dirname "$log")/cache" "${args[@]}" >"$log" 2>&1 || status=$?
  if [ "$status" -eq 124 ]; then
    echo timeout
  elif [ "$status" -eq 0 ] && grep -q "^$top: PASS" "$log" \
       && ! grep -qE "^$top: FAIL|Assertion failed|\\\$error|Error:|^(ERROR|FATAL): " "$log"; then
    echo pass
  else
    echo fail
  fi
}

# ---------------------------------------------------------------- file lists
# Every path into rtl/ is pointed at the copy, and a list that still names the
# product afterwards is refused.
point_lists() {
  local copy=$1 source=$2 target=$3
  sed -E "s#^(-f |-v |\+incdir\+)?rtl/#\1$copy/rtl/#" "$source" >"$target"
  sed -E -i "s#^(-f |-v |\+incdir\+)?rtl/#\1$copy/rtl/#" "$copy/rtl/crw_rtl.f"
  ! grep -hqE '^(-f |-v |\+incdir\+)?rtl/' "$target" "$copy/rtl/crw_rtl.f"
}

test_list() {
  if [ "$1" = unit ]; then echo "dv/unit/$2.f"; else echo "$TOP_F"; fi
}

# ---------------------------------------------------------------- baseline
# A test counts for a kill only if it passes on the unchanged RTL. Each one is
# run once per invocation and its time sets the mutant time limit.
baseline() {
  local kind=$1 name=$2 seed=$3 stamp=$OUT/baseline/$2.$3 start result
  mkdir -p "$OUT/baseline"
  (
    flock 9
    if [ ! -e "$stamp.result" ]; then
      start=$(date +%s)
      result=$(simulate "$kind" "$name" "$seed" "$(test_list "$kind" "$name")" "$stamp.log" 1800)
      echo "$result $(( $(date +%s) - start ))" >"$stamp.result"
    fi
  ) 9>"$stamp.lock"
  cat "$stamp.result"
}

# ---------------------------------------------------------------- one row
run_row() {
  local id=$1 file=$2 line=$3 kind=$4 old=$5 new=$6 test=$7 waiver=$8
  local unit dir tests entry name seed tkind verdict="survived" caught="-" base limit result
  unit=$(basename "$file" .v | cut -d_ -f1-2)
  dir=$OUT/$id
  rm -rf "$dir"; mkdir -p "$dir"
  cp -r rtl "$dir/rtl"

  # apply the fault
  if ! OLD=$old NEW=$new awk -v n="$line" '
      NR == n { i = index($0, ENVIRON["OLD"]); if (i == 0) bad = 1
                else $0 = substr($0, 1, i - 1) ENVIRON["NEW"] substr($0, i + length(ENVIRON["OLD"])) }
      { print } END { exit bad }' "$file" >"$dir/$file" || cmp -s "$file" "$dir/$file"; then
    echo "$id $unit $kind line-gone -" >"$dir/result"; cat "$dir/result"; return
  fi

  # A row with an equivalence proof is tried by the proof first, because no
  # test can kill an equivalent fault and a row without a named test would
  # otherwise run every test of both lists.
  if [ "$test" = "-" ] && [ -e "$EQUIV/$id.eqy" ]; then
    sed "s#@GATE@#$dir#g" "$EQUIV/$id.eqy" >"$dir/$id.eqy"
    if eqy -f -j "$EQY_JOBS" -d "$dir/eqy" "$dir/$id.eqy" >"$dir/eqy.log" 2>&1; then
      echo "$id $unit $kind equivalent eqy:$id.eqy" >"$dir/result"
      cat "$dir/result"
      rm -rf "$dir/eqy" "$dir/rtl"
      return
    fi
    echo "$id: equivalence proof did not pass (see $dir/eqy.log), tests follow" >>"$dir/notes"
  fi

  # A waived row keeps its verdict whatever the tests do, so it is not run.
  if [ "$test" = "-" ] && [ "$waiver" != "-" ]; then
    echo "$id $unit $kind waived -" >"$dir/result"
    cat "$dir/result"
    rm -rf "$dir/rtl"
    return
  fi

  # tests to try
  if [ "$test" != "-" ]; then
    tests=("${test/:/ }")
  else
    mapfile -t tests < <(grep -vE '^\s*(#|$)' "$UNIT_LIST" | awk -v tb="${unit}_tb" '$1 == tb {print $1, $2}';
                         grep -vE '^\s*(#|$)' "$TOP_LIST" | awk '{print $1, $2}')
  fi

  for entry in "${tests[@]}"; do
    read -r name seed <<<"$entry"
    if grep -qE "^$name( |$)" "$UNIT_LIST"; then tkind=unit; else tkind=top; fi
    read -r base limit <<<"$(baseline "$tkind" "$name" "$seed")"
    if [ "$base" != pass ]; then
      echo "$id: $name $seed does not pass on the unchanged RTL ($base), not used" >>"$dir/notes"
      [ "$test" != "-" ] && verdict="baseline-$base"
      continue
    fi
    limit=$(( 5 * limit + 120 ))
    local flist=$dir/$name.$seed.f
    if ! point_lists "$dir" "$(test_list "$tkind" "$name")" "$flist"; then
      verdict=list-error; break
    fi
    result=$(simulate "$tkind" "$name" "$seed" "$flist" "$dir/$name.$seed.log" "$limit")
    case $result in
      fail) verdict=killed; caught="$name:$seed"; break ;;
      build-error) verdict=build-error; break ;;
      timeout) verdict=timeout ;;
    esac
  done

  # a survivor with an equivalence proof is equivalent only if eqy passes
  if [ "$verdict" = survived ] && [ -e "$EQUIV/$id.eqy" ] && [ ! -e "$dir/eqy.log" ]; then
    sed "s#@GATE@#$dir#g" "$EQUIV/$id.eqy" >"$dir/$id.eqy"
    if eqy -f -j "$EQY_JOBS" -d "$dir/eqy" "$dir/$id.eqy" >"$dir/eqy.log" 2>&1; then
      verdict=equivalent; caught="eqy:$id.eqy"
    else
      echo "$id: equivalence proof did not pass (see $dir/eqy.log)" >>"$dir/notes"
    fi
  fi
  if [ "$verdict" = survived ] && [ "$waiver" != "-" ]; then verdict=waived; fi
  echo "$id $unit $kind $verdict $caught" >"$dir/result"
  cat "$dir/result"

  # The RTL copy and the proof folder are dropped once decided, and the logs
  # are compressed, to keep a whole-table run within a few hundred megabytes.
  if [ "$verdict" = equivalent ]; then rm -rf "$dir/eqy"; fi
  rm -rf "$dir/rtl" "$dir/cache"
  find "$dir" -name '*.log' -size +1M -exec gzip -f {} + || true
}
export -f run_row simulate point_lists test_list baseline
export POPPY OUT EQUIV EQY_JOBS UNIT_LIST TOP_LIST TOP_F

# ---------------------------------------------------------------- run
mkdir -p "$OUT"
rm -rf "$OUT/baseline"
start=$(date +%s)
pattern=$(printf '%s\n' "${units[@]}" | sort -u | paste -sd'|')
rows=()
while IFS=$'\t' read -r id file line kind operator old new test waiver; do
  [[ "$(basename "$file" .v | cut -d_ -f1-2)" =~ ^($pattern)$ ]] || continue
  rows+=("$id")
  printf '%s\0' "$id" "$file" "$line" "$kind" "$old" "$new" "$test" "$waiver" >>"$OUT/rows.$$"
done < <(grep -P '^M[0-9]+\t' "$TABLE")
[ ${#rows[@]} -gt 0 ] || { echo "no rows for units: ${units[*]}"; echo "0 passed, 1 failed"; exit 1; }
xargs -0 -n 8 -P "$jobs" bash -c 'run_row "$@"' run_row <"$OUT/rows.$$" >/dev/null
rm -f "$OUT/rows.$$"

# ---------------------------------------------------------------- summary
passed=0; failed=0; skipped=0; bad=0
printf '%-5s %-9s %-8s %-12s %s\n' id unit kind result test
for id in "${rows[@]}"; do
  if [ -s "$OUT/$id/result" ]; then
    read -r _ unit kind verdict caught <"$OUT/$id/result"
  else
    unit=$(basename "$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$TABLE")" .v | cut -d_ -f1-2)
    kind=-; verdict=no-result; caught=-
  fi
  printf '%-5s %-9s %-8s %-12s %s\n' "$id" "$unit" "$kind" "$verdict" "$caught"
  case $verdict in
    killed) passed=$((passed + 1)) ;;
    waived|equivalent) skipped=$((skipped + 1)) ;;
    *) failed=$((failed + 1))
       if grep -qx "$unit" <<<"$enabled"; then bad=$((bad + 1)); fi ;;
  esac
  if [ "$update" -eq 1 ] && [ "$verdict" = killed ]; then
    awk -F'\t' -v OFS='\t' -v id="$id" -v test="$caught" '$1 == id && $8 == "-" { $8 = test } { print }' \
      "$TABLE" >"$TABLE.new" && mv "$TABLE.new" "$TABLE"
  fi
done
for id in "${rows[@]}"; do cat "$OUT/$id/notes" 2>/dev/null || true; done
echo "run time: $(( $(date +%s) - start )) s"
echo "$passed passed, $failed failed, $skipped skipped"
[ "$bad" -eq 0 ]
