#!/usr/bin/env python3
# ============================================================================
# drc_lvs.py : PDK rule check and LVS of the merged layout
# ============================================================================

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from collections import Counter
from pathlib import Path

TOP = "crw_top"
LVS_MATCH = "Congratulations! Netlists match."
DRC_DONE = re.compile(r"KLayout DRC run for .* completed in ")


class CheckError(Exception):
    pass


def kit_dir():
    root = os.environ.get("PDK_ROOT")
    if not root:
        raise CheckError("PDK_ROOT is not set")
    path = Path(root) / "ihp-sg13g2" / "libs.tech" / "klayout" / "tech"
    if not path.is_dir():
        raise CheckError(f"no KLayout set-up of the PDK in {path}")
    return path


def fresh(run_dir):
    # No report of an earlier run may be read.
    if run_dir.exists():
        shutil.rmtree(run_dir)
    run_dir.mkdir(parents=True)


def run(command, log):
    start = time.time()
    with open(log, "w") as output:
        status = subprocess.call(command, stdout=output, stderr=subprocess.STDOUT)
    return status, time.time() - start


def need(path, what):
    if not path.is_file():
        raise CheckError(f"missing {what} {path}")
    return path


# ---------------------------------------------------------------- rule check
def drc(gds, run_dir, cores):
    script = need(kit_dir() / "drc" / "run_drc.py", "rule check script")
    fresh(run_dir)
    status, seconds = run([sys.executable, str(script), f"--path={gds}", f"--topcell={TOP}",
                           f"--run_dir={run_dir}", f"--mp={cores}", "--run_mode=deep"],
                          run_dir / "drc.log")
    reports = sorted(run_dir.glob("*.lyrdb"))
    if not reports:
        raise CheckError(f"rule check exit {status}, no result database")

    # A part that was stopped leaves an empty result database, so every part
    # must also have logged its end.
    parts = list(run_dir.glob(f"{gds.name.split('.')[0]}_{TOP}_*.log"))
    unfinished = [log.name for log in parts if not DRC_DONE.search(log.read_text())]
    if not parts or unfinished:
        raise CheckError(f"rule check exit {status}, unfinished parts: {', '.join(unfinished) or 'all'}")

    # Count the markers of every rule in every result database.
    counts = Counter()
    for report in reports:
        try:
            root = ElementTree.parse(report).getroot()
        except ElementTree.ParseError as error:
            raise CheckError(f"{report.name}: {error}")
        items = root.find("items")
        if items is None:
            raise CheckError(f"{report.name}: no item list")
        for item in items.findall("item"):
            counts[item.findtext("category", "?").strip("'")] += 1

    print(f"rule check: {len(reports)} result database(s), {seconds:.0f} s, exit {status}")
    for rule, count in sorted(counts.items()):
        print(f"  {rule:<32} {count:>8}")
    print(f"rule check: {sum(counts.values())} violations")
    return status == 0 and not counts


# ---------------------------------------------------------------- LVS
def lvs(gds, netlists, run_dir):
    script = need(kit_dir() / "lvs" / "run_lvs.py", "LVS script")
    fresh(run_dir)

    # The routed netlist names its cells, so the cell netlists follow it.
    cdl = run_dir / "schematic.cdl"
    with open(cdl, "w") as output:
        for netlist in netlists:
            output.write(need(netlist, "netlist").read_text())
            output.write("\n")

    status, seconds = run([sys.executable, str(script), f"--layout={gds}", f"--netlist={cdl}",
                           f"--topcell={TOP}", f"--run_dir={run_dir}", "--run_mode=deep"],
                          run_dir / "lvs.log")
    database = run_dir / f"{gds.name.split('.')[0]}.lvsdb"
    log = run_dir / f"{gds.name.split('.')[0]}.log"
    need(database, "LVS database")
    match = LVS_MATCH in need(log, "LVS log").read_text()
    print(f"LVS: {seconds:.0f} s, exit {status}, " + ("netlists match" if match else "netlists differ"))
    return status == 0 and match


# ---------------------------------------------------------------- main
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("step", choices=("drc", "lvs"))
    parser.add_argument("gds", type=Path)
    parser.add_argument("run_dir", type=Path)
    parser.add_argument("--cdl", type=Path, nargs="+",
                        help="routed netlist first, then the netlists of its cells")
    parser.add_argument("--cores", type=int, default=1)
    args = parser.parse_args()

    gds = need(args.gds.resolve(), "layout")
    if args.step == "drc":
        passed = drc(gds, args.run_dir.resolve(), args.cores)
    else:
        if args.cdl is None:
            raise CheckError("LVS needs --cdl")
        passed = lvs(gds, [path.resolve() for path in args.cdl], args.run_dir.resolve())
    print(f"drc_lvs: {args.step} " + ("passes" if passed else "fails"))
    return 0 if passed else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except CheckError as error:
        sys.exit(f"drc_lvs: {error}")
