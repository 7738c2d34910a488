#!/usr/bin/env python3
"""Fold the per-test result files of a run into one verdict.

Each *.result file holds lines "PASS name" or "FAIL name". Results in a subfolder
carry its name as a prefix (verilator/top_x1_write). A failure listed in
dv/known_failures.txt is reported but does not fail the run. An expected test
given on the command line without a result fails, and so does a run with no
result at all.
"""
import pathlib
import sys


def load_known(path):
    known = {}
    if not path.exists():
        return known
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        known[name] = reason.strip()
    return known


def main():
    folder = pathlib.Path(sys.argv[1])
    known = load_known(pathlib.Path(__file__).resolve().parents[1] / "known_failures.txt")
    passed, failed, known_failed = [], [], []
    for result in sorted(folder.rglob("*.result")):
        prefix = "" if result.parent == folder else f"{result.parent.relative_to(folder)}/"
        for line in result.read_text().splitlines():
            verdict, _, name = line.strip().partition(" ")
            name = prefix + name
            if verdict == "PASS":
                passed.append(name)
            elif verdict == "FAIL":
                (known_failed if name in known else failed).append(name)
            else:
                failed.append(f"{result}: unparsed line {line!r}")
    expected = sys.argv[2:]
    seen = set(passed) | set(failed) | set(known_failed)
    for name in expected:
        if not any(done == name or done.startswith(name + ".") for done in seen):
            (known_failed if name in known else failed).append(name + " (no result)")
    for name in known_failed:
        print(f"known failure: {name} ({known[name]})")
    for name in failed:
        print(f"FAILED: {name}")
    total_failed = len(failed) + len(known_failed)
    print(f"{len(passed)} passed, {total_failed} failed")
    if not passed and not total_failed:
        print("no test ran")
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
