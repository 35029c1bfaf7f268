#!/usr/bin/env python3
# ============================================================================
# draw_mutants.py : draw mutant lines and faults for the mutant table
# ============================================================================
"""Draw RTL lines with shuf and give each a fault from a fixed operator list.

Lines are drawn per unit in proportion to its candidate lines, at least two
per unit, half in control logic and half in data logic. Rows are appended,
never rewritten, and a line already in the table is not drawn again.

Usage: draw_mutants.py TABLE COUNT SEED WORK_DIR FILE...
"""
import hashlib
import os
import re
import subprocess
import sys

# ---------------------------------------------------------------- operators
# Each operator is (name, pattern, replacement). The first one that matches
# outside a select or a replication count wins, and only its first match is
# changed.
OPERATORS = [
    ("and-to-or",     r"&&", "||"),
    ("or-to-and",     r"\|\|", "&&"),
    ("eq-to-ne",      r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq",      r"!=(?!=)", "=="),
    ("lt-to-le",      r"(?<![<=])<(?![<=])", "<="),
    ("ge-to-gt",      r">=", ">"),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("bitand-to-or",  r"(?<![&~])&(?![&])", "|"),
    ("bitor-to-and",  r"(?<![|~])\|(?![|])", "&"),
    ("one-to-zero",   r"1'b1", "1'b0"),
    ("zero-to-one",   r"1'b0", "1'b1"),
    ("drop-not",      r"!(?!=)", ""),
    ("drop-invert",   r"~", ""),
]

HEADER = [
    "# Mutant table. Every row is a deliberate test bug: a one-line RTL fault",
    "# that is applied only to a copy of rtl/ in the build folder, never to the",
    "# product. Rows are drawn by dv/mutants/draw_mutants.py and only appended.",
    "# The test column is filled by the mutant runner, the waiver column by hand.",
    "id\tfile\tline\tkind\toperator\told\tnew\ttest\twaiver",
]

# ---------------------------------------------------------------- line filters
# Reset branches are left out as well: most of their registers are written
# before they are read, so a changed reset value is rarely a real fault.
SKIP = re.compile(r"^\s*(//|`|localparam\b|parameter\b|module\b|endmodule\b|function\b"
                  r"|endfunction\b|always\b|for\s*\(|begin\b|default\b|\);?\s*$|\(\s*$|$"
                  r"|end\b(?!\s+else\s+if)|((input|output|inout)\s+)?(wire|reg|integer|genvar)\b[^=]*$)")
RESET = re.compile(r"if\s*\(\s*!\s*rst_ni\s*\)")
DECLARATION = re.compile(r"\b(?:wire|reg)\s+(?:signed\s+)?(\[[^\]]+\])?\s*([A-Za-z_]\w*)\s*(\[[^\]]+\])?")
TARGET = re.compile(r"^\s*(?:assign\s+|(?:wire|reg)\s+(?:signed\s+)?(?:\[[^\]]+\]\s*)?)?([A-Za-z_]\w*)")
STATEMENT_END = re.compile(r"(;|\bbegin(\s*:\s*\w+)?|\bend\w*(\s*:\s*\w+)?|\belse)$")
LABEL = re.compile(r"^\s*[\w']+(\s*,\s*[\w']+)*\s*:(?!:)\s*")
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?(if|case|casez|while)\s*\(")
CONTROL_WORDS = set("""
    valid rvalid bvalid ready arready awready wready gnt grant req request state ptr head tail
    full empty room free wait kill cmt commit committed committing sq squash squashed
    hold held busy hit deny fault flt err error decerr lock locked guard arm resv sel
    select pick done dead stall replay retry older oldest young younger pend pending go
    last first en we count gap age turn rr won event match overlap pass keep need active
    ok allowed inside eligible bar fence block blocking hazard wake avail leave final
    finished outst satisfied cut skip stays onehot dv two left vec slot new
""".split())


def unit_of(path):
    return "_".join(os.path.basename(path).split("_")[:2]).removesuffix(".v")


def structural(code):
    """Mask selects and replication counts, whose arithmetic sets widths only."""
    masked, depth = [], 0
    for char in code:
        depth += char == "["
        masked.append(char if depth == 0 else " ")
        depth -= char == "]" and depth > 0
    return re.sub(r"\{([^{},]*)\{", lambda count: "{" + " " * len(count.group(1)) + "{", "".join(masked))


def classify(code, head, position, widths):
    """Control for a condition, a single-bit target or a control signal."""
    if CONDITION.match(head):
        return "control"
    question = code.find("?")
    if 0 <= question and position < question:
        return "control"
    statement = LABEL.sub("", head)
    target = TARGET.match(statement)
    if not target:
        return "data"
    name, rest, selects = target.group(1), statement[target.end():], []
    while rest.lstrip().startswith("["):
        rest = rest.lstrip()
        depth, end = 0, 0
        for end, char in enumerate(rest):
            depth += (char == "[") - (char == "]")
            if depth == 0:
                break
        selects.append(rest[1:end])
        rest = rest[end + 1:]
    if not re.match(r"\s*<?=[^=]", rest):
        return "data"
    packed, unpacked = widths.get(name, (False, False))
    bit_selects = sum(":" not in select for select in selects)
    words = {word.rstrip("0123456789") for word in name.split("_")}
    single = bit_selects >= packed + unpacked and not any(":" in select for select in selects)
    return "control" if single or words & CONTROL_WORDS else "data"


def candidates(paths, taken):
    for path in paths:
        with open(path) as handle:
            text = handle.read()
        widths = {match.group(2): (bool(match.group(1)), bool(match.group(3)))
                  for match in DECLARATION.finditer(text)}
        head, previous, depth, reset_depth = "", ";", 0, None
        for number, line in enumerate(text.splitlines(), 1):
            code = line.split("//")[0].rstrip()
            if not code.strip():
                continue
            balanced = previous.count("(") == previous.count(")")
            if STATEMENT_END.search(previous) or LABEL.fullmatch(previous) \
                    or (CONDITION.match(previous) and balanced and previous.endswith(")")):
                head = code
            previous = code
            in_reset = reset_depth is not None
            if RESET.search(code):
                reset_depth = depth
            depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
            if in_reset and depth <= reset_depth:
                reset_depth = None
            if in_reset or RESET.search(code) or SKIP.match(line) or (path, number) in taken:
                continue
            masked = structural(code)
            for name, pattern, replacement in OPERATORS:
                found = re.search(pattern, masked)
                if found:
                    start, stop = found.span()
                    mutated = code[:start] + replacement + code[stop:]
                    yield {"file": path, "line": number, "unit": unit_of(path),
                           "kind": classify(code, head, start, widths), "operator": name,
                           "old": code.strip(), "new": mutated.strip()}
                    break


# ---------------------------------------------------------------- quotas
def quotas(sizes, count):
    floor = min(2, count // len(sizes))
    share = {unit: floor for unit in sizes}
    spare = count - floor * len(sizes)
    total = sum(sizes.values())
    exact = {unit: spare * sizes[unit] / total for unit in sizes}
    for unit in sizes:
        share[unit] += int(exact[unit])
    left = count - sum(share.values())
    for unit in sorted(sizes, key=lambda unit: exact[unit] - int(exact[unit]), reverse=True)[:left]:
        share[unit] += 1
    return share


def split(share):
    """Halve each unit's share, giving odd extras to control and data in turn."""
    plan, extra = {}, "control"
    for unit in sorted(share):
        half = share[unit] // 2
        plan[unit] = {"control": half, "data": half}
        if share[unit] % 2:
            plan[unit][extra] += 1
            extra = "data" if extra == "control" else "control"
    return plan


# ---------------------------------------------------------------- draw
def shuf(rows, count, source):
    keys = "".join(f"{row['file']}\t{row['line']}\n" for row in rows)
    drawn = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                           input=keys, capture_output=True, text=True, check=True).stdout
    chosen = {tuple(line.split("\t")) for line in drawn.splitlines()}
    return [row for row in rows if (row["file"], str(row["line"])) in chosen]


def main():
    if len(sys.argv) < 6:
        sys.exit(__doc__)
    table, count, seed, work, paths = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4], sys.argv[5:]

    # existing rows
    taken, number = set(), 0
    if os.path.exists(table):
        with open(table) as handle:
            for line in handle:
                fields = line.rstrip("\n").split("\t")
                if re.match(r"^M\d+$", fields[0]):
                    taken.add((fields[1], int(fields[2])))
                    number = max(number, int(fields[0][1:]))
                elif line.startswith("#"):
                    # numbers of rows that left stay used
                    for used in re.findall(r"\bM(\d+)\b", line):
                        number = max(number, int(used))

    # candidate pool
    pool = {}
    for row in candidates(paths, taken):
        pool.setdefault(row["unit"], {"control": [], "data": []})[row["kind"]].append(row)
    sizes = {unit: len(kinds["control"]) + len(kinds["data"]) for unit, kinds in pool.items()}
    plan = split(quotas({unit: size for unit, size in sizes.items() if size}, count))

    # seeded random source for shuf
    os.makedirs(work, exist_ok=True)
    source = os.path.join(work, f"random.{seed}")
    with open(source, "wb") as handle:
        block = seed.encode()
        for _ in range(4096):
            block = hashlib.sha256(block).digest()
            handle.write(block)

    # a unit short of one kind takes the rest from the other, and units with
    # spare lines of the scarce kind make up the total
    for unit in plan:
        for kind, other in (("control", "data"), ("data", "control")):
            short = max(0, plan[unit][kind] - len(pool[unit][kind]))
            plan[unit][kind] -= short
            plan[unit][other] += short
    for kind, other in (("control", "data"), ("data", "control")):
        while sum(plan[unit][kind] for unit in plan) < count // 2:
            spare = [unit for unit in sorted(plan) if len(pool[unit][kind]) > plan[unit][kind]]
            spare = [unit for unit in spare if plan[unit][other] > 1] \
                or [unit for unit in spare if plan[unit][other] > 0]
            if not spare:
                break
            unit = max(spare, key=lambda unit: len(pool[unit][kind]) - plan[unit][kind])
            plan[unit][kind] += 1
            plan[unit][other] -= 1

    rows = []
    for unit in sorted(plan):
        for kind in ("control", "data"):
            rows += shuf(pool[unit][kind], plan[unit][kind], source)

    # append
    new_table = not os.path.exists(table)
    with open(table, "a") as handle:
        if new_table:
            handle.write("\n".join(HEADER) + "\n")
        handle.write(f"# draw: seed {seed}, {len(rows)} rows, units {' '.join(sorted(plan))}\n")
        for row in rows:
            number += 1
            handle.write(f"M{number:02d}\t{row['file']}\t{row['line']}\t{row['kind']}\t{row['operator']}"
                         f"\t{row['old']}\t{row['new']}\t-\t-\n")
    for unit in sorted(plan):
        print(f"{unit}: {sizes[unit]} candidate lines, {plan[unit]['control']} control, {plan[unit]['data']} data")


if __name__ == "__main__":
    main()
