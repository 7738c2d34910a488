#!/usr/bin/env python3

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def fail(message):
    sys.exit(f"pnr summary: {message}")


def read_text(path):
    if not path.is_file():
        fail(f"missing {path}")
    return path.read_text(errors="replace")


def read_figures(path):
    """Return the 'key: value' lines of a report as a dict, refusing any other line."""
    figures = {}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        if not line.strip():
            continue
        match = re.fullmatch(r"([A-Za-z0-9_]+): (\S+)", line.strip())
        if not match:
            fail(f"{path}:{number}: cannot parse '{line}'")
        figures[match.group(1)] = match.group(2)
    return figures


def number(figures, key, source):
    if key not in figures:
        fail(f"no '{key}' in {source}")
    try:
        return float(figures[key])
    except ValueError:
        fail(f"'{key}' in {source} is '{figures[key]}', not a number")


def drc_count(reports, logs):
    """Violations left by the detailed router, from its report and its log."""
    report = reports / "5_route_drc.rpt"
    listed = len(re.findall(r"^\s*violation type:", read_text(report), re.M))
    counts = re.findall(r"Number of violations = (\d+)", read_text(logs / "5_2_route.log"))
    if not counts:
        fail(f"no violation count in {logs / '5_2_route.log'}")
    return max(listed, int(counts[-1]))


def hold_buffers(logs):
    """Buffers that hold repair put in, at clock tree synthesis and after global routing."""
    total = 0
    for name in ("4_1_cts.log", "5_1_grt.log"):
        text = read_text(logs / name)
        if "repair_timing" not in text:
            fail(f"no timing repair in {logs / name}")
        total += sum(int(count) for count in re.findall(r"Inserted (\d+) hold buffers", text))
    return total


def collect(work, variant):
    base = Path(work)
    reports = base / "reports" / "asap7" / variant / "base"
    logs = base / "logs" / "asap7" / variant / "base"
    results = base / "results" / "asap7" / variant / "base"
    final_file = reports / "ckb_final.rpt"
    final = read_figures(final_file)

    lines = []
    for corner in CORNERS:
        for check in ("setup", "hold", "recovery", "removal"):
            key = f"{check}_wns_{corner}"
            if final.get(key) == "untimed":
                fail(f"{check} is not timed at {corner} ({final_file})")
        for check in ("setup", "hold"):
            wns = number(final, f"{check}_wns_{corner}", final_file)
            tns = number(final, f"{check}_tns_{corner}", final_file)
            lines.append(f"{check} WNS {corner} (ps): {wns:.1f}")
            lines.append(f"{check} TNS {corner} (ps): {tns:.1f}")
        for check in ("recovery", "removal"):
            wns = number(final, f"{check}_wns_{corner}", final_file)
            lines.append(f"{check} WNS {corner} (ps): {wns:.1f}")
    lines.append(f"cells: {int(number(final, 'cells', final_file))}")
    lines.append(f"area (um2): {number(final, 'area_um2', final_file):.1f}")
    lines.append(f"core area (um2): {number(final, 'core_um2', final_file):.1f}")
    lines.append(f"hold buffers: {hold_buffers(logs)}")
    lines.append(f"DRC violations: {drc_count(reports, logs)}")
    lines.append(f"unrouted nets: {int(number(final, 'unrouted_nets', final_file))}")

    for name in ("6_final.v", "6_final.def", "6_final.odb"):
        if not (results / name).is_file():
            fail(f"missing {results / name}")
    try:
        start = int(read_text(base / "start").strip())
        end = int(read_text(base / "end").strip())
    except ValueError:
        fail(f"cannot read the run time in {base}")
    lines.append(f"run time (min): {(end - start) / 60:.1f}")
    print("\n".join(lines))


def verdict(path):
    """Fail on any negative slack, DRC violation or unrouted net."""
    text = read_text(Path(path))
    figures = {}
    for line in text.splitlines():
        match = re.fullmatch(r"([^:]+): (\S+)", line.strip())
        if not match:
            fail(f"{path}: cannot parse '{line}'")
        figures[match.group(1)] = float(match.group(2))
    misses = []
    for corner in CORNERS:
        for check in ("setup", "hold", "recovery", "removal"):
            key = f"{check} WNS {corner} (ps)"
            if key not in figures:
                fail(f"no '{key}' in {path}")
            if figures[key] < 0:
                misses.append(f"{check} at {corner}")
    for key in ("DRC violations", "unrouted nets"):
        if key not in figures:
            fail(f"no '{key}' in {path}")
        if figures[key] > 0:
            misses.append(key)
    if misses:
        fail("missed: " + ", ".join(misses))
    print("pnr summary: met")


def main():
    parser = argparse.ArgumentParser(description="Read the layout reports of one variant.")
    parser.add_argument("--verdict", metavar="SUMMARY")
    parser.add_argument("work", nargs="?")
    parser.add_argument("variant", nargs="?")
    args = parser.parse_args()
    if args.verdict:
        verdict(args.verdict)
    elif args.work and args.variant:
        collect(args.work, args.variant)
    else:
        parser.error("give WORK VARIANT, or --verdict SUMMARY")


if __name__ == "__main__":
    main()
