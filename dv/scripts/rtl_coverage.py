#!/usr/bin/env python3
"""Line, branch and cover-property figures of each variant from Verilator coverage files.

A variant's points are those of its own top-level runs, over the files of its file list. Unit
testbench runs add hits to the same points. Lines and branches are counted per source location,
so instances and parameter sets of one module share their hits.
"""
import argparse
import collections
import pathlib
import re
import sys

LIMIT = 90.0

# Source folder or file prefix to reporting unit, first match wins
UNITS = [
    ("rtl/top/ckb_port_arb", "port_arb"),
    ("rtl/top/", "top"),
    ("rtl/fe/", "fe"),
    ("rtl/wr/", "wr"),
    ("rtl/rd/", "rd"),
    ("rtl/fab/", "fab"),
    ("rtl/safety/", "safety"),
    ("rtl/regs/", "regs"),
    ("rtl/ctrl/", "ctrl"),
    ("rtl/common/", "common"),
    ("rtl/pkg/", "pkg"),
    ("rtl/hn/ckb_hn_port", "hn_port"),
    ("rtl/hn/ckb_hn_trk", "hn_trk"),
    ("rtl/hn/ckb_hn_sf", "hn_sf"),
    ("rtl/hn/ckb_hn_mem", "hn_mem"),
    ("rtl/hn/ckb_hn_arb", "hn_arb"),
    ("rtl/hn/ckb_hn_lock", "hn_lock"),
    ("rtl/hn/ckb_hn_safety", "hn_safety"),
    ("rtl/hn/ckb_hn_regs", "hn_regs"),
    ("rtl/hn/", "hn_top"),
]


class Failure(Exception):
    pass


def unit_of(path):
    for prefix, unit in UNITS:
        if path.startswith(prefix):
            return unit
    return "other"


def read_filelist(path):
    files = []
    for line in pathlib.Path(path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line or line.startswith("+"):
            continue
        if line.startswith("-f "):
            files += read_filelist(line[3:].strip())
            continue
        files.append(line)
    return files


def parse_lines(spec):
    lines = set()
    for part in filter(None, spec.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_data(path):
    """Points of one coverage file: key (file, line, column, type, comment) to [count, lines]."""
    points = {}
    text = pathlib.Path(path).read_text(encoding="latin-1").splitlines()
    if not text or not text[0].startswith("# SystemC::Coverage"):
        raise Failure(f"{path}: not a coverage file")
    for number, line in enumerate(text[1:], 2):
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise Failure(f"{path}:{number}: unparsed line {line[:80]!r}")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        try:
            key = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), fields["t"],
                   fields.get("o", ""))
        except (KeyError, ValueError):
            raise Failure(f"{path}:{number}: point without file, line or type") from None
        lines = parse_lines(fields.get("S", ""))
        entry = points.setdefault(key, [0, lines, set()])
        entry[0] += int(match.group(2))
        entry[1] |= lines
        entry[2].add(fields.get("h", ""))
    return points


def read_waivers(path):
    """Point exclusions (file, text) and known cover-point misses (name), each with its reason."""
    lines, covers = [], {}
    for number, raw in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        raw = raw.strip()
        if not raw or raw.startswith("#"):
            continue
        fields = [field.strip() for field in raw.split(" | ")]
        words = fields[0].split()
        if words[0] == "line" and len(words) in (2, 3) and len(fields) == 3 and fields[2]:
            lines.append({"file": words[-1], "variant": words[1] if len(words) == 3 else None,
                          "text": fields[1], "reason": fields[2], "where": f"{path}:{number}",
                          "used": 0})
        elif fields[0].startswith("cover ") and len(fields) == 2 and fields[1]:
            covers[fields[0][6:].strip()] = fields[1]
        else:
            raise Failure(f"{path}:{number}: unparsed waiver {raw!r}")
    return lines, covers


def source_lines(path, cache={}):
    if path not in cache:
        cache[path] = pathlib.Path(path).read_text().splitlines()
    return cache[path]


def waived(waivers, variant, path, line):
    text = source_lines(path)
    content = text[line - 1] if 0 < line <= len(text) else ""
    for waiver in waivers:
        if waiver["variant"] not in (None, variant):
            continue
        if waiver["file"] == path and waiver["text"] in content:
            waiver["used"] += 1
            return True
    return False


def is_branch(key):
    # Decision arms: if, else and ?: arms, case items, and the arms Verilator files as lines
    kind, comment = key[3], key[4]
    return kind == "branch" or (kind == "line" and comment != "block")


def variant_figures(name, files, own, extra, waivers, out):
    files = set(files)
    points = {key: value for key, value in own.items() if key[0] in files}
    if not points:
        raise Failure(f"{name}: no coverage point in the files of the variant")
    for key, value in extra.items():
        if key in points:
            points[key][0] += value[0]

    # A waiver takes out every point that starts on a matching line, with the lines of its block
    line_hits = collections.defaultdict(int)
    branches = {}
    covers = collections.defaultdict(int)
    waived_count = 0
    for key, (count, lines, _) in points.items():
        if key[3] == "user":
            covers[(key[0], key[4])] += count
            continue
        if waived(waivers, name, key[0], key[1]):
            waived_count += 1
            continue
        for line in lines:
            line_hits[(key[0], line)] = max(line_hits[(key[0], line)], count)
        if is_branch(key):
            branches[key] = count

    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed = []
    for (path, line), count in sorted(line_hits.items()):
        row = table[unit_of(path)]
        row[1] += 1
        row[0] += count > 0
        if not count:
            missed.append((path, line, "line"))
    for key, count in sorted(branches.items()):
        row = table[unit_of(key[0])]
        row[3] += 1
        row[2] += count > 0
        if not count:
            missed.append((key[0], key[1], f"branch {key[4]} col {key[2]}"))

    out.mkdir(parents=True, exist_ok=True)
    with open(out / "missed.txt", "w") as listing:
        for path, line, what in sorted(missed):
            text = source_lines(path)[line - 1].strip() if line <= len(source_lines(path)) else ""
            listing.write(f"{path}:{line}: {what}: {text}\n")
    return table, covers, waived_count


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--variant", action="append", default=[], metavar="NAME=FILELIST")
    parser.add_argument("--data", action="append", default=[], metavar="NAME=FILE",
                        help="coverage file of a variant's run, or of a unit run with NAME unit")
    args = parser.parse_args()

    try:
        line_waivers, cover_waivers = read_waivers(args.waivers)
        variants = dict(item.split("=", 1) for item in args.variant)
        data = collections.defaultdict(list)
        for item in args.data:
            name, _, path = item.partition("=")
            if not pathlib.Path(path).is_file() or not pathlib.Path(path).stat().st_size:
                raise Failure(f"missing coverage file {path}")
            data[name].append(path)
        if not variants:
            raise Failure("no variant given")

        def merged(name):
            total = {}
            for path in data[name]:
                for key, value in read_data(path).items():
                    entry = total.setdefault(key, [0, set(), set()])
                    entry[0] += value[0]
                    entry[1] |= value[1]
                    entry[2] |= value[2]
            return total

        units = merged("unit")
        failed = []
        all_covers = {}
        measured = set()
        for name, filelist in variants.items():
            if not data[name]:
                raise Failure(f"{name}: no coverage file")
            files = read_filelist(filelist)
            measured.update((name, path) for path in files)
            table, covers, waived_count = variant_figures(
                name, files, merged(name), units, line_waivers, args.out / name)
            print(f"{name}: {len(data[name])} top-level and {len(data['unit'])} unit coverage files, "
                  f"{waived_count} points excluded")
            print(f"  {'unit':<10} {'lines':>17} {'branches':>17}")
            totals = [0, 0, 0, 0]
            for unit, row in sorted(table.items()):
                totals = [a + b for a, b in zip(totals, row)]
                print(f"  {unit:<10} {row[0]:>5}/{row[1]:<5} {percent(row[0], row[1]):5.1f}% "
                      f"{row[2]:>5}/{row[3]:<5} {percent(row[2], row[3]):5.1f}%")
            line_pct, branch_pct = percent(totals[0], totals[1]), percent(totals[2], totals[3])
            print(f"  {'all':<10} {totals[0]:>5}/{totals[1]:<5} {line_pct:5.1f}% "
                  f"{totals[2]:>5}/{totals[3]:<5} {branch_pct:5.1f}%")
            if totals[1] == 0 or totals[3] == 0:
                failed.append(f"{name}: no line or no branch counted")
            if line_pct < LIMIT or branch_pct < LIMIT:
                failed.append(f"{name}: lines {line_pct:.1f}%, branches {branch_pct:.1f}%, "
                              f"under {LIMIT:.0f}%")
            for key, count in covers.items():
                all_covers.setdefault(key, {})[name] = count

        print("cover properties (hits per variant):")
        for (path, label), counts in sorted(all_covers.items()):
            shown = ", ".join(f"{name} {count}" for name, count in sorted(counts.items()))
            state = "hit" if any(counts.values()) else "MISSED"
            reason = cover_waivers.get(f"{path}:{label}") or cover_waivers.get(label)
            note = f" (known: {reason})" if reason and state == "MISSED" else ""
            print(f"  {state:<6} {label:<24} {path}: {shown}{note}")
            if state == "MISSED" and not reason:
                failed.append(f"cover property {label} of {path} not hit")
        # A waiver of a file or variant left out of this run is not checked
        for waiver in line_waivers:
            scope = [waiver["variant"]] if waiver["variant"] else list(variants)
            if not any((name, waiver["file"]) in measured for name in scope):
                continue
            if not waiver["used"]:
                failed.append(f"{waiver['where']}: waiver matches no counted line")
    except Failure as failure:
        print(f"FAIL: {failure}")
        return 1

    for line in failed:
        print(f"FAIL: {line}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
