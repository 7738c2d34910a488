#!/usr/bin/env python3
import argparse
import pathlib
import sys

import yaml
from cocotb_coverage.coverage import merge_coverage


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged", type=pathlib.Path)
    parser.add_argument("files", nargs="*", type=pathlib.Path)
    args = parser.parse_args()

    files = [path for path in args.files if path.is_file() and path.stat().st_size]
    if not files:
        print("no coverage file to merge")
        return 1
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
    width = max(len(name) for name, _, _ in rows)
    for name, percentage, empty in rows:
        missing = f"  missing: {', '.join(empty[:6])}{' ...' if len(empty) > 6 else ''}" if empty else ""
        print(f"{name:<{width}}  {percentage:6.1f}%{missing}")
    print(f"{len(files)} files merged, {sum(1 for _, p, _ in rows if p >= 100)} of {len(rows)} "
          f"cover points full")
    return 0


if __name__ == "__main__":
    sys.exit(main())
