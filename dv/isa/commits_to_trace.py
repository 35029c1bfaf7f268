#!/usr/bin/env python3
# ============================================================================
# commits_to_trace.py : Commit log to hart replay trace
# ============================================================================

import argparse
import re
import sys

# ---------------------------------------------------------------- address map
PROGRAM_BASE = 0x80000000
DATA_BASE    = 0x80010000
DATA_END     = 0x80020000

LINE = re.compile(r"core\s+\d+:\s+\d+\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)(.*)$")

LOADS  = {0: ("LB", 1, True), 1: ("LH", 2, True), 2: ("LW", 4, True),
          4: ("LBU", 1, False), 5: ("LHU", 2, False)}
STORES = {0: ("SB", 1), 1: ("SH", 2), 2: ("SW", 4)}
LOADS_STORES = {entry[0] for entry in LOADS.values()} | {entry[0] for entry in STORES.values()}
ATOMICS = {0x02: "LR", 0x03: "SC", 0x01: "AMOSWAP", 0x00: "AMOADD", 0x04: "AMOXOR",
           0x0c: "AMOAND", 0x08: "AMOOR", 0x10: "AMOMIN", 0x14: "AMOMAX",
           0x18: "AMOMINU", 0x1c: "AMOMAXU"}


class TraceError(Exception):
    pass


def decode(insn):
    """Return (op, size, signed, rs2, aq, rl) for a memory instruction, else None."""
    if insn & 3 == 3:
        opcode = insn & 0x7f
        funct3 = (insn >> 12) & 7
        rs2 = (insn >> 20) & 31
        if opcode == 0x03 and funct3 in LOADS:
            op, size, signed = LOADS[funct3]
            return op, size, signed, None, 0, 0
        if opcode == 0x23 and funct3 in STORES:
            op, size = STORES[funct3]
            return op, size, False, rs2, 0, 0
        if opcode == 0x2f and funct3 == 2 and (insn >> 27) in ATOMICS:
            op = ATOMICS[insn >> 27]
            return op, 4, False, None if op == "LR" else rs2, (insn >> 26) & 1, (insn >> 25) & 1
        if opcode in (0x03, 0x23, 0x2f):
            raise TraceError(f"memory instruction {insn:08x} is outside RV32IMAC")
        return None
    quadrant = insn & 3
    funct3 = (insn >> 13) & 7
    if quadrant == 0 and funct3 == 2:
        return "LW", 4, True, None, 0, 0
    if quadrant == 0 and funct3 == 6:
        return "SW", 4, False, ((insn >> 2) & 7) + 8, 0, 0
    if quadrant == 2 and funct3 == 2:
        return "LW", 4, True, None, 0, 0
    if quadrant == 2 and funct3 == 6:
        return "SW", 4, False, (insn >> 2) & 31, 0, 0
    return None


def parse_tail(text):
    """Register writes and memory accesses of one commit line."""
    writes, accesses = [], []
    tokens = text.split()
    i = 0
    while i < len(tokens):
        token = tokens[i]
        if re.fullmatch(r"x\d+", token):
            writes.append((int(token[1:]), int(tokens[i + 1], 16)))
            i += 2
        elif token == "mem":
            addr = int(tokens[i + 1], 16)
            data = None
            if i + 2 < len(tokens) and tokens[i + 2].startswith("0x"):
                data = int(tokens[i + 2], 16)
                i += 1
            accesses.append((addr, data))
            i += 2
        else:
            raise TraceError(f"unparsed commit field '{token}'")
    return writes, accesses


def extend(value, size, signed):
    value &= (1 << (8 * size)) - 1
    if signed and value >> (8 * size - 1):
        value -= 1 << (8 * size)
    return value & 0xffffffff


def convert(lines, source):
    regs = [0] * 32
    memory = {}
    out = []
    exited = False
    for number, line in enumerate(lines, 1):
        match = LINE.match(line.rstrip())
        if not match:
            if line.strip():
                raise TraceError(f"line {number}: not a commit record: {line.strip()}")
            continue
        pc, insn = int(match.group(1), 16), int(match.group(2), 16)
        writes, accesses = parse_tail(match.group(3))
        info = decode(insn) if pc >= PROGRAM_BASE else None
        if info is None:
            if accesses and pc >= PROGRAM_BASE:
                raise TraceError(f"line {number}: memory access by non-memory instruction")
            for reg, value in writes:
                regs[reg] = value
            continue

        op, size, signed, rs2, aq, rl = info
        addr = accesses[0][0] if accesses else None
        if addr is None and op != "SC":
            raise TraceError(f"line {number}: {op} without a logged access")
        if op == "SC" and addr is None:
            addr = None
        if addr is not None and not DATA_BASE <= addr < DATA_END:
            if op == "SW" and accesses[0][1] == 1:
                exited = True
                break
            raise TraceError(f"line {number}: {op} at {addr:08x} is outside the data area")
        if addr is not None and addr % size and op not in LOADS_STORES:
            raise TraceError(f"line {number}: misaligned {op} at {addr:08x}")
        result = writes[0][1] if writes else None
        store_data = regs[rs2] if rs2 is not None else None

        # check the value against the trace's own image of memory
        def read(a, n):
            for k in range(n):
                if a + k not in memory:
                    raise TraceError(f"line {number}: {op} reads byte {a + k:08x} "
                                     "that the program never wrote")
            return sum(memory[a + k] << (8 * k) for k in range(n))

        def write(a, n, value):
            for k in range(n):
                memory[a + k] = (value >> (8 * k)) & 0xff

        if op in ("LB", "LH", "LW", "LBU", "LHU", "LR"):
            if result is None:
                raise TraceError(f"line {number}: {op} to x0 has no logged value")
            if extend(read(addr, size), size, signed) != result:
                raise TraceError(f"line {number}: {op} value {result:08x} disagrees with the trace")
            response = result
        elif op in ("SB", "SH", "SW"):
            if accesses[0][1] != store_data & ((1 << (8 * size)) - 1):
                raise TraceError(f"line {number}: {op} data disagrees with x{rs2}")
            write(addr, size, store_data)
            response = 0
        elif op == "SC":
            if result is None:
                raise TraceError(f"line {number}: SC to x0 has no logged result")
            if result == 0:
                if addr is None:
                    raise TraceError(f"line {number}: successful SC without a logged write")
                write(addr, 4, store_data)
            response = result
            if addr is None:
                # a failed SC logs no address: take it from rs1
                rs1 = (insn >> 15) & 31
                addr = regs[rs1]
                if not DATA_BASE <= addr < DATA_END:
                    raise TraceError(f"line {number}: SC at {addr:08x} is outside the data area")
        else:
            if result is None:
                raise TraceError(f"line {number}: {op} to x0 has no logged old value")
            if read(addr, 4) != result:
                raise TraceError(f"line {number}: {op} old value disagrees with the trace")
            if len(accesses) < 2 or accesses[1][1] is None:
                raise TraceError(f"line {number}: {op} without a logged write")
            write(addr, 4, accesses[1][1])
            response = result

        sd = "-" if store_data is None else f"{store_data:08x}"
        out.append(f"{op:<8} {addr - PROGRAM_BASE:08x} {aq} {rl} {sd:<8} {response:08x}")
        for reg, value in writes:
            regs[reg] = value

    if not exited:
        raise TraceError("the program did not reach its exit")
    if not out:
        raise TraceError("no memory operation was logged")
    header = [
        f"# Generated by dv/isa/run_isa.sh from {source} with the instruction-set",
        "# simulator's commit log. Do not edit.",
        "# op, TCM byte address, aq, rl, store data (register value, - for none),",
        "# expected response data",
    ]
    return header + out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--source", required=True)
    parser.add_argument("log")
    args = parser.parse_args()
    with open(args.log) as handle:
        lines = handle.readlines()
    try:
        trace = convert(lines, args.source)
    except TraceError as error:
        print(f"{args.log}: {error}", file=sys.stderr)
        return 1
    sys.stdout.write("\n".join(trace) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
