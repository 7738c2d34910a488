#!/usr/bin/env python3
import argparse
import pathlib
import re
import sys
import xml.etree.ElementTree as ElementTree


def read_cases(path):
    if not path.exists():
        return None, f"no results file {path.name}"
    if path.stat().st_size == 0:
        return None, f"empty results file {path.name}"
    try:
        root = ElementTree.parse(path).getroot()
    except ElementTree.ParseError as error:
        return None, f"unreadable results file {path.name}: {error}"
    cases = []
    for case in root.iter("testcase"):
        name = case.get("name") or "unnamed"
        verdict, reason = "PASS", ""
        for tag in ("failure", "error", "skipped"):
            element = case.find(tag)
            if element is not None:
                verdict = "FAIL"
                message = element.get("message") or (element.text or "").strip()
                reason = f"{tag}: {message.splitlines()[0] if message else 'no message'}"
                break
        cases.append((name, verdict, reason))
    return cases, ""


def read_rc(path):
    if path is None:
        return 0, ""
    if not path.exists():
        return 1, "no exit status recorded"
    text = path.read_text().strip()
    if not re.fullmatch(r"-?\d+", text):
        return 1, f"unparsed exit status {text!r}"
    return int(text), ""


def error_lines(path, limit=20):
    if path is None or not path.exists():
        return []
    lines = []
    for line in path.read_text(errors="replace").splitlines():
        if re.search(r"\berror\b|\bfatal\b|assert", line, re.IGNORECASE):
            lines.append(line.rstrip())
            if len(lines) == limit:
                break
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("results", type=pathlib.Path)
    parser.add_argument("--rc-file", type=pathlib.Path)
    parser.add_argument("--log", type=pathlib.Path)
    parser.add_argument("--name", default="")
    parser.add_argument("--result", type=pathlib.Path)
    args = parser.parse_args()

    prefix = f"{args.name}." if args.name else ""
    module = args.name or args.results.parent.name
    lines, failures = [], []

    cases, problem = read_cases(args.results)
    if cases is None:
        failures.append(problem)
    elif not cases:
        failures.append("no test ran")
    else:
        for name, verdict, reason in cases:
            lines.append(f"{verdict} {prefix}{name}")
            if verdict == "FAIL":
                failures.append(f"{name}: {reason}")

    rc, problem = read_rc(args.rc_file)
    if problem:
        failures.append(problem)
    elif rc != 0:
        failures.append(f"simulator exit status {rc}")
        lines.append(f"FAIL {module}")
        for line in error_lines(args.log):
            print(f"  {line}")

    if (cases is None or not cases or problem) and f"FAIL {module}" not in lines:
        lines.append(f"FAIL {module}")

    passed = sum(1 for line in lines if line.startswith("PASS"))
    failed = sum(1 for line in lines if line.startswith("FAIL"))
    for failure in failures:
        print(f"FAILED {module}: {failure}")
    print(f"{passed} passed, {failed} failed")

    if args.result:
        args.result.parent.mkdir(parents=True, exist_ok=True)
        args.result.write_text("".join(f"{line}\n" for line in lines))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
