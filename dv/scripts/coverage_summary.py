#!/usr/bin/env python3
import argparse
import pathlib
import sys

import yaml
from cocotb_coverage.coverage import merge_coverage


def read_known(path):
    """Cover points or bins (point=bin) that are known to stay empty, with their reasons."""
    known = {}
    if path is None:
        return known
    for raw in pathlib.Path(path).read_text().splitlines():
        raw = raw.strip()
        if raw.startswith("cover "):
            name, _, reason = raw[6:].partition(" | ")
            known[name.strip()] = reason.strip()
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--waivers", type=pathlib.Path)
    parser.add_argument("merged", type=pathlib.Path)
    parser.add_argument("files", nargs="*", type=pathlib.Path)
    args = parser.parse_args()

    missing = [path for path in args.files if not path.is_file() or not path.stat().st_size]
    if args.waivers and missing:
        print(f"FAIL: missing cover-point file {missing[0]}")
        return 1
    files = [path for path in args.files if path.is_file() and path.stat().st_size]
    if not files:
        print("no coverage file to merge")
        return 1
    known = read_known(args.waivers)
    merge_coverage(lambda text: None, str(args.merged), *map(str, files))
    database = yaml.safe_load(args.merged.read_text())

    # Leaves only: every cover point and cross with its empty bins
    rows = []
    for name, item in sorted(database.items()):
        hits = item.get("bins:_hits")
        if hits is None:
            continue
        empty = [str(label) for label, count in hits.items() if count < item.get("at_least", 1)]
        rows.append((name, item["cover_percentage"], empty))
    if not rows:
        print("FAIL: no cover point in the merged files")
        return 1
    width = max(len(name) for name, _, _ in rows)
    failed = []
    for name, percentage, empty in rows:
        missing = f"  missing: {', '.join(empty[:6])}{' ...' if len(empty) > 6 else ''}" if empty else ""
        print(f"{name:<{width}}  {percentage:6.1f}%{missing}")
        for label in empty:
            reason = known.get(name) or known.get(f"{name}={label}")
            if reason:
                print(f"  known: {name}={label} ({reason})")
            elif args.waivers:
                failed.append(f"{name}={label}")
    print(f"{len(files)} files merged, {sum(1 for _, p, _ in rows if p >= 100)} of {len(rows)} "
          f"cover points full")
    for label in failed:
        print(f"FAIL: cover bin {label} not hit")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
