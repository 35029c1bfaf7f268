#!/usr/bin/env bash
# ============================================================================
# run_isa.sh : Build ISA programs and write their replay traces
# ============================================================================
set -euo pipefail

CC=${RISCV_CC:-riscv64-unknown-elf-gcc}
SPIKE=${SPIKE:-spike}
CASES=dv/tests/cases/isa
OUT=${1:-build/isa}

# ---------------------------------------------------------------- tools
# The simulator calls the device-tree compiler at start-up.
for tool in "$CC" "$SPIKE" dtc python3; do
  command -v "$tool" >/dev/null || { echo "run_isa.sh: $tool not found" >&2; exit 1; }
done

mkdir -p "$OUT"
status=0
for src in "$CASES"/*.S; do
  name=$(basename "$src" .S)

  # ---------------------------------------------------------------- build
  "$CC" -march=rv32imac -mabi=ilp32 -nostdlib -nostartfiles -T dv/isa/isa.ld \
    -o "$OUT/$name.elf" "$src" dv/isa/isa_end.S

  # ---------------------------------------------------------------- run with commit log
  # Zicclsm in the ISA string makes the simulator perform misaligned loads
  # and stores, as the LSU does, instead of trapping them.
  if ! timeout 120 "$SPIKE" --isa=rv32imac_zicclsm -m16 --log-commits --instructions=500000 \
       "$OUT/$name.elf" 2>"$OUT/$name.commits" >"$OUT/$name.out"; then
    echo "run_isa.sh: $name: simulator failed" >&2
    status=1
    continue
  fi

  # ---------------------------------------------------------------- convert
  if python3 dv/isa/commits_to_trace.py --source "$name.S" "$OUT/$name.commits" \
       >"$OUT/$name.trace"; then
    cp "$OUT/$name.trace" "$CASES/$name.trace"
    echo "$name: $(grep -vc '^#' "$CASES/$name.trace") memory operations"
  else
    status=1
  fi
done
exit $status
