#!/usr/bin/env python3

import argparse
import re
import sys
from pathlib import Path


def read_figures(path):
    """Return the 'name: value' lines of a summary as a dict."""
    text = Path(path).read_text()
    figures = {}
    for line in text.splitlines():
        match = re.match(r"^([a-z][^:]*): (\S+)$", line)
        if match:
            figures[match.group(1)] = match.group(2)
    return figures


def need(figures, name, source):
    if name not in figures:
        sys.exit(f"summary: no '{name}' in {source}")
    return float(figures[name])


def collect(args):
    synth_file = Path(args.synth) / "summary.txt"
    slow_file = Path(args.slow) / "summary.txt"
    fast_file = Path(args.fast) / "summary.txt"
    synth = read_figures(synth_file)
    slow = read_figures(slow_file)
    fast = read_figures(fast_file)
    try:
        estimate = float(args.estimate)
    except ValueError:
        sys.exit(f"summary: no slack estimate after layout ('{args.estimate}')")

    lines = [
        f"cells: {int(need(synth, 'cells', synth_file))}",
        f"registers: {int(need(synth, 'registers', synth_file))}",
        f"macros: {int(need(synth, 'macros', synth_file))}",
        f"area (um2): {need(synth, 'area (um2)', synth_file):.1f}",
        f"setup slack, estimate after layout (ps): {estimate:.1f}",
        f"setup slack, synthesis netlist with wires by fan-out (ps): "
        f"{need(synth, 'worst setup slack (ps)', synth_file):.1f}",
        f"total negative slack, same (ps): "
        f"{need(synth, 'total negative slack (ps)', synth_file):.1f}",
        f"failing endpoints, same: {int(need(synth, 'failing endpoints', synth_file))}",
        f"endpoints within {need(synth, 'endpoints within the margin (ps)', synth_file):.0f} ps, "
        f"same: {int(need(synth, 'endpoints within the margin', synth_file))}",
        f"setup slack, slow corner, no wire load (ps): "
        f"{need(slow, 'worst setup slack (ps)', slow_file):.1f}",
        f"setup violations, same: {int(need(slow, 'setup violations', slow_file))}",
        f"hold slack, fast corner, no wire load (ps): "
        f"{need(fast, 'worst hold slack (ps)', fast_file):.1f}",
        f"total negative hold slack, same (ps): "
        f"{need(fast, 'total negative hold slack (ps)', fast_file):.1f}",
        f"hold violations, same: {int(need(fast, 'hold violations', fast_file))}",
    ]
    print("\n".join(lines))
    print()
    print(Path(synth_file).read_text().split("\n\n", 1)[1].strip())


def verdict(path):
    figures = read_figures(path)
    names = [
        "setup slack, estimate after layout (ps)",
        "setup slack, synthesis netlist with wires by fan-out (ps)",
        "setup slack, slow corner, no wire load (ps)",
    ]
    failed = [name for name in names if need(figures, name, path) < 0]
    for name in failed:
        print(f"synth: negative {name}")
    if failed:
        sys.exit("synth: setup not met at the slow corner")
    print("synth: setup met at the slow corner before layout")


def main():
    parser = argparse.ArgumentParser(description="Synthesis and netlist timing summary")
    parser.add_argument("--synth")
    parser.add_argument("--slow")
    parser.add_argument("--fast")
    parser.add_argument("--estimate")
    parser.add_argument("--verdict")
    args = parser.parse_args()
    if args.verdict:
        verdict(args.verdict)
    else:
        collect(args)


if __name__ == "__main__":
    main()
