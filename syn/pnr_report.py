#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : Layout figures and sign-off verdict from the reports
# ============================================================================

import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
# A_ADDR (12), A_DIN and A_BM (16 or 8 each), A_WEN, A_MEN and A_REN
MACRO_INPUT_PINS = {
    "RM_IHPSG13_1P_4096x16_c3_bm_bist": 47,
    "RM_IHPSG13_1P_4096x8_c3_bm_bist": 31,
}
# Only data and mask inputs may be tied to a constant.
TIED_ALLOWED = ("A_DIN", "A_BM")
BANK_PATHS = (("write_grant", "write grant, fill to encoder"),
              ("encode", "encoder, lanes to check bits"),
              ("encode_inputs", "encoder, inputs to check bits"),
              ("decode", "decoder, macro to registers"))
FIGURE = re.compile(r"^(\S+)\s+(-?\d+(?:\.\d+)?)$")
SLACK = re.compile(r"^\s*(-?\d+\.\d+)\s+slack \((MET|VIOLATED)\)$")
END_ROW = re.compile(r"^(\S+) \((\S+)\)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+) \((MET|VIOLATED)\)$")
END_HEADER = re.compile(r"^((min|max)_delay/(hold|setup) group \S+|\s*Required\s+Actual|"
                        r"Endpoint\s+Delay\s+Delay\s+Slack|-+|)$")
DRC_COUNT = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")
NO_PATHS = "No paths found."


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path.name}")
    return path.read_text().splitlines()


# ---------------------------------------------------------------- signoff.rpt
def read_figures(path):
    sections = {}
    current = None
    for number, line in enumerate(read(path), 1):
        if line.startswith("==== "):
            current = sections.setdefault(line[5:].strip(), {})
            continue
        match = FIGURE.match(line)
        if current is None or not match:
            raise ReportError(f"{path.name}:{number}: cannot parse '{line}'")
        current[match.group(1)] = float(match.group(2))
    return sections


def figure(sections, section, name):
    if section not in sections:
        raise ReportError(f"signoff.rpt: missing section '{section}'")
    if name not in sections[section]:
        raise ReportError(f"signoff.rpt: missing figure '{name}' in '{section}'")
    return sections[section][name]


# ---------------------------------------------------------------- path reports
def path_slacks(path):
    lines = read(path)
    starts = sum(1 for line in lines if line.startswith("Startpoint: "))
    slacks = [float(m.group(1)) for m in map(SLACK.match, lines) if m]
    if starts == 0 or starts != len(slacks):
        raise ReportError(f"{path.name}: {starts} paths with {len(slacks)} slack lines")
    return slacks


def endpoint_slacks(path):
    slacks = {}
    for number, line in enumerate(read(path), 1):
        match = END_ROW.match(line)
        if match:
            slacks[match.group(1)] = float(match.group(5))
        elif not END_HEADER.match(line):
            raise ReportError(f"{path.name}:{number}: cannot parse '{line}'")
    return slacks


def raw_reset_ends(path):
    ends = []
    empty = False
    for number, line in enumerate(read(path), 1):
        match = END_ROW.match(line)
        if match:
            ends.append(match.group(1))
        elif line.strip() == NO_PATHS:
            empty = True
        elif not END_HEADER.match(line):
            raise ReportError(f"{path.name}:{number}: cannot parse '{line}'")
    if empty == bool(ends):
        raise ReportError(f"{path.name}: {len(ends)} endpoints and {'a' if empty else 'no'} '{NO_PATHS}'")
    return ends


def tied_pins(path, count):
    groups = {}
    for number, line in enumerate(read(path), 1):
        pin = line.strip().rsplit("/", 1)[-1]
        group = pin.split("[", 1)[0]
        if group not in TIED_ALLOWED:
            raise ReportError(f"{path.name}:{number}: input {line.strip()} is tied")
        groups[group] = groups.get(group, 0) + 1
    if sum(groups.values()) != count:
        raise ReportError(f"{path.name} lists {sum(groups.values())} pins, signoff.rpt {count}")
    return groups


def route_drc(report, log):
    violations = sum(1 for line in read(report) if line.startswith("violation type"))
    counts = [int(m.group(1)) for m in map(DRC_COUNT.search, read(log)) if m]
    if not counts:
        raise ReportError(f"{log.name}: no violation count of the router")
    if counts[-1] != violations:
        raise ReportError(f"router counts {counts[-1]} violations, {report.name} lists {violations}")
    return violations


# ---------------------------------------------------------------- main
def main(reports, logs):
    sections = read_figures(reports / "signoff.rpt")
    drc = route_drc(reports / "5_route_drc.rpt", logs / "5_2_route.log")
    macros = int(figure(sections, "macro pins", "macros"))
    pins = int(figure(sections, "macro pins", "macro_input_pins"))
    timed = int(figure(sections, "macro pins", "macro_timed_pins"))
    tied = int(figure(sections, "macro pins", "macro_tied_pins"))
    counts = {cell: int(figure(sections, "macro pins", cell)) for cell in MACRO_INPUT_PINS}
    expected = sum(MACRO_INPUT_PINS[cell] * count for cell, count in counts.items())
    tied_groups = tied_pins(reports / "signoff_macro_tied.rpt", tied)
    failures = []
    if macros == 0 or macros != sum(counts.values()) or pins != expected:
        failures.append(f"{pins} input pins on {macros} macros, {expected} expected")
    if timed + tied != pins:
        failures.append(f"{timed} timed and {tied} tied of {pins} macro input pins")

    rows = [
        ("Routed nets", "%d" % figure(sections, "nets", "routed_nets")),
        ("Unrouted nets", "%d" % figure(sections, "nets", "unrouted_nets")),
        ("Router DRC violations", "%d" % drc),
        ("Core area (mm2)", "%.3f" % (figure(sections, "area", "core_area_um2") / 1e6)),
        ("Utilization (%)", "%.1f" % (100 * figure(sections, "area", "utilization"))),
        ("Cells", "%d" % figure(sections, "area", "cells")),
        ("Macros", " + ".join("%d" % count for count in counts.values())),
        ("Macro input pins, timed", "%d of %d" % (timed, pins)),
        ("Macro input pins, tied", ", ".join("%s %d" % item for item in sorted(tied_groups.items()))
         or "0"),
    ]
    if figure(sections, "nets", "unrouted_nets") != 0:
        failures.append("unrouted nets")
    if drc != 0:
        failures.append("router DRC violations")

    for corner in CORNERS:
        section = f"timing {corner}"
        for name, label in (("setup_wns_ns", "setup WNS"), ("setup_tns_ns", "setup TNS"),
                            ("hold_wns_ns", "hold WNS"), ("hold_tns_ns", "hold TNS")):
            value = figure(sections, section, name)
            rows.append((f"{corner} {label} (ns)", "%.3f" % value))
            if value < 0:
                failures.append(f"{corner} {label}")

        hold = endpoint_slacks(reports / f"signoff_macro_hold_{corner}.rpt")
        if len(hold) != timed:
            failures.append(f"{corner} hold timed on {len(hold)} of {timed} macro pins")
        rows.append((f"{corner} macro pins with hold", "%d of %d" % (len(hold), timed)))
        if hold:
            rows.append((f"{corner} macro pin hold WNS (ns)", "%.3f" % min(hold.values())))
            if min(hold.values()) < 0:
                failures.append(f"{corner} macro pin hold")

        for name, label in (("recovery", "recovery"), ("removal", "removal"),
                            ("reset_macro_max", "reset to SRAM setup"),
                            ("reset_macro_min", "reset to SRAM hold")):
            worst = min(path_slacks(reports / f"signoff_{name}_{corner}.rpt"))
            rows.append((f"{corner} {label} WNS (ns)", "%.3f" % worst))
            if worst < 0:
                failures.append(f"{corner} {label}")

        ends = raw_reset_ends(reports / f"signoff_raw_reset_macro_{corner}.rpt")
        rows.append((f"{corner} rst_ni paths to SRAM pins", "%d" % len(ends)))
        for end in ends:
            print(f"pnr_report: {corner} path from rst_ni to {end}")
        if ends:
            failures.append(f"{corner} rst_ni reaches SRAM pins")

        for name, label in BANK_PATHS:
            worst = min(path_slacks(reports / f"signoff_{name}_{corner}.rpt"))
            rows.append((f"{corner} {label} (ns)", "%.3f" % worst))
            if worst < 0:
                failures.append(f"{corner} {label}")

    for label, value in rows:
        print(f"{label:<44} {value:>18}")
    if failures:
        print("pnr_report: sign-off fails: " + ", ".join(failures))
        return 1
    print("pnr_report: sign-off passes")
    return 0


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: pnr_report.py REPORT_DIR LOG_DIR")
    try:
        sys.exit(main(Path(sys.argv[1]), Path(sys.argv[2])))
    except ReportError as error:
        sys.exit(f"pnr_report: {error}")
