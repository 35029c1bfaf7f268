#!/usr/bin/env bash
# ============================================================================
# run_coverage.sh : line and branch coverage of the RTL
# ============================================================================
set -uo pipefail

# ---------------------------------------------------------------- settings
out=${1:-build/cov}
jobs=${JOBS:-$(nproc)}
limit=${COV_LIMIT:-90}
verilator=${VERILATOR:-verilator}
tests=dv/tests/tests.list
units=dv/tests/unit.list
known=dv/tests/known_issues.list
exclusions=dv/cov/exclusions.txt

# The top-level file list is taken from dv/ or, while it still lives there,
# from dv/tb/.
top_f=${TB_F:-dv/crw_tb.f}
[ -f "$top_f" ] || top_f=dv/tb/crw_tb.f

fail() { echo "coverage: $*"; echo "0 passed, 1 failed"; exit 1; }

command -v "$verilator" >/dev/null || fail "$verilator not found"
command -v verilator_coverage >/dev/null || fail "verilator_coverage not found"
[ -f "$exclusions" ] || fail "$exclusions is missing"
mkdir -p "$out/dat"
rm -f "$out"/dat/*.dat "$out"/*.result

# ---------------------------------------------------------------- build
# Line coverage also gives the if/else and case arms that are counted as
# branches. Random start states need unique X values at build time.
build() {
  local top=$1 flist=$2 threads=$3
  shift 3
  "$verilator" --binary --timing --assert --coverage-line --coverage-user "$@" \
    --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
    --top-module "$top" -f "$flist" -Mdir "$out/obj_$top" -j "$threads" -o sim \
    >"$out/build_$top.log" 2>&1 || { tail -20 "$out/build_$top.log"; return 1; }
}

# The builds run side by side, because most of a build is the single-threaded
# translation of the sources. The unit builds compile on two threads each, to
# keep the memory of all compilers within that of a small machine, and
# without optimization, because the store-buffer unit build holds one C++
# function of some 30 MB that takes many minutes to optimize and the unit
# runs are short.
pids=()
tops=()
if [ -f "$top_f" ] && [ -s "$tests" ]; then
  echo "coverage: building crw_tb from $top_f"
  build crw_tb "$top_f" "$jobs" &
  pids+=($!)
  tops+=(crw_tb)
fi
[ -s "$units" ] || fail "$units is missing or empty"
for top in $(grep -vE '^\s*(#|$)' "$units" | awk '{print $1}' | sort -u); do
  [ -f "dv/unit/$top.f" ] || fail "dv/unit/$top.f is missing"
  echo "coverage: building $top"
  build "$top" "dv/unit/$top.f" 2 -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 &
  pids+=($!)
  tops+=("$top")
done
for i in "${!pids[@]}"; do
  wait "${pids[$i]}" || fail "build of ${tops[$i]} failed"
done

runs=()
if [ -f "$top_f" ] && [ -s "$tests" ]; then
  # The longest runs start first, so that they do not set the end of the run.
  long_runs=()
  while read -r name seed start _; do
    case $name in
      latency*|throughput) long_runs+=("top crw_tb $name $seed${start:+ $start}") ;;
      *) runs+=("top crw_tb $name $seed${start:+ $start}") ;;
    esac
  done < <(grep -vE '^\s*(#|$)' "$tests")
  runs=("${long_runs[@]}" "${runs[@]}")
else
  echo "coverage: top-level testbench or test list missing, unit testbenches only"
fi

while read -r top seed _; do
  runs+=("unit $top $top $seed")
done < <(grep -vE '^\s*(#|$)' "$units")

# ---------------------------------------------------------------- run
run_one() {
  local kind=$1 top=$2 name=$3 seed=$4 start=${5:-}
  local log="$out/dat/$name.$seed.log"
  local args=(+verilator+seed+"$seed" +verilator+coverage+file+"$out/dat/$name.$seed.dat")
  [ "$kind" = top ] && args+=(+TEST="$name")
  # The latency tests measure their bound over 100,000 loads in make test.
  # Here they count coverage only, so a quarter of the loads is enough.
  case $name in
    latency*) args+=(+LOADS=25000) ;;
  esac
  if [ "$start" = random-start ]; then
    args+=(+verilator+rand+reset+2)
  else
    args+=(+verilator+rand+reset+0)
  fi
  local status=0
  # A wall-clock guard against a stuck simulator only. Every test has its own
  # cycle watchdog.
  timeout 1200 "$out/obj_$top/sim" "${args[@]}" >"$log" 2>&1 || status=$?
  if [ "$status" -eq 0 ] && grep -q "^$top: PASS" "$log" \
     && ! grep -qE "^$top: FAIL|Assertion failed|%Error" "$log"; then
    echo "PASS $name $seed" >"$log.result"
  else
    echo "FAIL $name $seed (exit $status)" >"$log.result"
  fi
}
export -f run_one
export out

printf '%s\n' "${runs[@]}" | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _

failed=0
results=$(ls "$out"/dat/*.result 2>/dev/null | wc -l)
if [ "$results" -ne "${#runs[@]}" ]; then
  echo "coverage: ${#runs[@]} runs listed, $results finished"
  failed=$((failed + 1))
fi
for r in "$out"/dat/*.result; do
  read -r verdict name seed _ <"$r"
  [ "$verdict" = PASS ] && continue
  if grep -qE "^$name( |$)" "$known" 2>/dev/null; then
    echo "coverage: known issue $name $seed fails, its data is kept"
  else
    echo "coverage: test $name $seed failed"
    failed=$((failed + 1))
  fi
done

dats=("$out"/dat/*.dat)
[ -e "${dats[0]}" ] || fail "no coverage data was written"

# ---------------------------------------------------------------- merge and report
verilator_coverage --write "$out/merged.dat" "${dats[@]}" >/dev/null || fail "merge failed"
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" >/dev/null || fail "export failed"
verilator_coverage --annotate "$out/annotated" "$out/merged.dat" >/dev/null 2>&1 || true

python3 - "$out/merged.info" "$exclusions" "$limit" <<'EOF' || failed=$((failed + 1))
import re
import sys

info, exclusions, limit = sys.argv[1], sys.argv[2], float(sys.argv[3])

# Exclusions: "rtl/FILE.v:LINE[-LINE]  reason", one a line.
excluded = {}
for number, text in enumerate(open(exclusions), 1):
    text = text.strip()
    if not text or text.startswith('#'):
        continue
    match = re.match(r'^(rtl/\S+):(\d+)(?:-(\d+))?\s+(\S.*)$', text)
    if not match:
        print(f"coverage: {exclusions}:{number} has no file, line and reason")
        sys.exit(1)
    first = int(match.group(2))
    last = int(match.group(3) or first)
    excluded.setdefault(match.group(1), set()).update(range(first, last + 1))

lines = {}
branches = {}
source = None
for text in open(info):
    text = text.strip()
    if text.startswith('SF:'):
        source = text[3:]
        source = source[source.find('rtl/'):] if 'rtl/' in source else source
    elif source and source.startswith('rtl/') and text.startswith('DA:'):
        line, hits = text[3:].split(',')[:2]
        key = (source, int(line))
        lines[key] = lines.get(key, 0) + int(hits)
    elif source and source.startswith('rtl/') and text.startswith('BRDA:'):
        line, block, branch, hits = text[5:].split(',')
        key = (source, int(line), block, branch)
        branches[key] = branches.get(key, 0) + (0 if hits == '-' else int(hits))

def kept(key):
    return key[1] not in excluded.get(key[0], ())

line_keys = [k for k in lines if kept(k)]
branch_keys = [k for k in branches if kept(k)]
if not line_keys or not branch_keys:
    print("coverage: no line or branch points in rtl/")
    sys.exit(1)

print(f"{'file':28} {'lines':>14} {'branches':>14}")
for name in sorted({k[0] for k in line_keys}):
    fl = [k for k in line_keys if k[0] == name]
    fb = [k for k in branch_keys if k[0] == name]
    hl = sum(1 for k in fl if lines[k] > 0)
    hb = sum(1 for k in fb if branches[k] > 0)
    pb = f"{100.0 * hb / len(fb):6.1f}%" if fb else "    -  "
    print(f"{name:28} {100.0 * hl / len(fl):6.1f}% {hl:3}/{len(fl):<3} {pb} {hb:3}/{len(fb):<3}")

hit_lines = sum(1 for k in line_keys if lines[k] > 0)
hit_branches = sum(1 for k in branch_keys if branches[k] > 0)
line_pct = 100.0 * hit_lines / len(line_keys)
branch_pct = 100.0 * hit_branches / len(branch_keys)
print(f"rtl/ line coverage   {line_pct:5.1f}% ({hit_lines}/{len(line_keys)})")
print(f"rtl/ branch coverage {branch_pct:5.1f}% ({hit_branches}/{len(branch_keys)})")
print(f"excluded lines: {sum(len(v) for v in excluded.values())}")
if line_pct < limit or branch_pct < limit:
    print(f"coverage: below {limit:.0f}%")
    sys.exit(1)
EOF

# ---------------------------------------------------------------- cover points
# Every cover statement of the checkers is a cover point of the test plan and
# must be hit at least once.
python3 - "$out/merged.dat" <<'EOF' || failed=$((failed + 1))
import re
import sys

points = {}
for raw in open(sys.argv[1], 'rb'):
    text = raw.decode('latin1').strip()
    if '\x01t\x02user' not in text:
        continue
    match = re.match(r"C '(.*)' (\d+)$", text)
    if not match:
        print(f"coverage: unparsed line in {sys.argv[1]}")
        sys.exit(1)
    fields = dict(re.findall(r'\x01(\w+)\x02([^\x01]*)', match.group(1)))
    key = f"{fields.get('f')}:{fields.get('o')}"
    points[key] = points.get(key, 0) + int(match.group(2))
if not points:
    print("coverage: no cover points recorded")
    sys.exit(1)
missed = sorted(k for k, v in points.items() if v == 0)
print(f"cover points hit     {len(points) - len(missed)}/{len(points)}")
for key in missed:
    print(f"coverage: cover point never hit: {key}")
sys.exit(1 if missed else 0)
EOF

if [ "$failed" -eq 0 ]; then
  echo "1 passed, 0 failed"
else
  echo "0 passed, 1 failed"
fi
[ "$failed" -eq 0 ]
