#!/usr/bin/env python3
import argparse
import re

# Per block: names that the register header must carry with the same value, and the sizes the test
# derives field masks and reset values from
PROFILES = {
    "iob": {
        "prefix": "ckb_pkg",
        "map_patterns": [r"^Reg\w+$", r"^Id(Magic|Version)$", r"^\w+Reset$",
                         r"^FatalDefault$", r"^ForcedEndCodes$", r"^NumDom$", r"^NumWin$"],
        "map_enums": ["ckb_fault_e", "ckb_state_e", "ckb_apply_e", "ckb_inj_point_e",
                      "ckb_dmode_e"],
        "size_names": ["AddrW", "WinGranW", "WinBaseW", "TrkW", "WrSlotW", "RdSlotW", "NumWrTrk",
                       "NumRdTrk", "NumWrSlot", "NumRdSlot", "FaultCodeW", "NumFaultCodes"],
    },
    "hn": {
        "prefix": "ckb_hn_pkg",
        "map_patterns": [r"^HnReg\w+$", r"^HnId(Magic|Version)$", r"^\w+Reset$",
                         r"^Hn\w+(Lsb|Bit)$", r"^HnTrkCapMax$", r"^Hn(Fatal|Stop)\w*$",
                         r"^Hn\w*ContainCodes$"],
        "map_enums": ["ckb_hn_fault_e", "ckb_hn_inj_point_e"],
        "size_names": ["AddrW", "PageW", "PageNumW", "MaxAgents", "AgentW", "NumReqTrk",
                       "ReqTrkW", "HnFaultCodeW", "HnNumFaultCodes", "HnTrkCapW", "HnTimeoutW",
                       "HnTickDivW", "HnInjPointW", "HnInjBitW", "HnFaultIndexW", "HnCountW",
                       "HnFaultPendDepth"],
    },
}

LITERAL = re.compile(r"(\d+)?'[sS]?([bodhBODH])([0-9a-fA-F_]+)")
FILL = re.compile(r"^'([01])$")
RANGE = re.compile(r"\[([^\]:]+):\s*0\s*\]")
BASES = {"b": 2, "o": 8, "d": 10, "h": 16}


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def evaluate(expr, known):
    expr = LITERAL.sub(lambda m: str(int(m.group(3).replace("_", ""),
                                         BASES[m.group(2).lower()])), expr)

    def name_value(match):
        name = match.group(0)
        if name not in known:
            raise KeyError(name)
        return str(known[name])

    expr = re.sub(r"\b[A-Za-z_]\w*\b", name_value, expr.strip())
    if not re.fullmatch(r"[0-9\s()+\-*/<>|&^~]+", expr):
        raise ValueError(expr)
    return int(eval(" ".join(expr.replace("/", "//").split()), {"__builtins__": {}}))


def evaluate_param(decl, expr, known):
    # A fill literal takes the declared width, as in logic [PageNumW-1:0] X = '1
    fill = FILL.match(expr.strip())
    if fill:
        if fill.group(1) == "0":
            return 0
        width = RANGE.search(decl)
        if not width:
            raise ValueError(expr)
        return (1 << (evaluate(width.group(1), known) + 1)) - 1
    return evaluate(expr, known)


def parse(sources, profile):
    values = {}
    kinds = {}
    items = []
    enum_re = re.compile(r"typedef\s+enum\b[^{]*\{(?P<body>[^}]*)\}\s*(?P<type>\w+)\s*;", re.S)
    param_re = re.compile(
        r"localparam\b(?P<decl>[^;=]*?)\b(?P<name>\w+)\s*=\s*(?P<expr>[^;]+);", re.S)

    def listed(name):
        return any(re.match(p, name) for p in profile["map_patterns"])

    # Enumerations and parameters in source order, so later ones may use earlier ones. Names
    # of context files are known for the values but are not part of the register map.
    for text, context in sources:
        text = strip_comments(text)
        for match in sorted(list(enum_re.finditer(text)) + list(param_re.finditer(text)),
                            key=lambda m: m.start()):
            if "body" in match.groupdict() and match.group("body") is not None:
                enum_type = match.group("type")
                for member in match.group("body").split(","):
                    name, _, expr = member.partition("=")
                    name = name.strip()
                    if not name or not expr:
                        continue
                    values[name] = evaluate(expr, values)
                    if enum_type in profile["map_enums"] and not context:
                        kinds[name] = "map"
                        items.append(name)
            else:
                name = match.group("name")
                try:
                    values[name] = evaluate_param(match.group("decl"), match.group("expr"), values)
                except (KeyError, ValueError) as error:
                    if listed(name) and not context:
                        raise SystemExit(f"gen_reg_table: cannot evaluate {name} ({error})")
                    continue
                if listed(name) and not context:
                    kinds[name] = "map"
                    items.append(name)
                elif name in profile["size_names"] and name not in kinds:
                    kinds[name] = "size"
                    items.append(name)

    missing = [n for n in profile["size_names"] if n not in values]
    if missing:
        raise SystemExit(f"gen_reg_table: not found in the package: {', '.join(missing)}")
    main_text = "".join(text for text, context in sources if not context)
    for enum_type in profile["map_enums"]:
        if enum_type not in main_text:
            raise SystemExit(f"gen_reg_table: enumeration {enum_type} not found")
    return [(name, values[name], kinds[name]) for name in items]


def main():
    parser = argparse.ArgumentParser(
        description="Write a C table of the register map names and sizes of a package.")
    parser.add_argument("--profile", choices=sorted(PROFILES), default="iob")
    parser.add_argument("--context", action="append", default=[], metavar="PKG_SV",
                        help="package read first for its values only")
    parser.add_argument("packages", nargs="+", metavar="PKG_SV")
    parser.add_argument("out", metavar="OUT_H")
    args = parser.parse_args()
    profile = PROFILES[args.profile]

    sources = []
    for path in args.context:
        with open(path, encoding="utf-8") as source:
            sources.append((source.read(), True))
    for path in args.packages:
        with open(path, encoding="utf-8") as source:
            sources.append((source.read(), False))
    entries = parse(sources, profile)

    prefix = profile["prefix"]
    upper = prefix.upper()
    origin = " and ".join(re.sub(r"\.sv$", "", p.split("/")[-1]) for p in args.packages)
    lines = [
        f"/* Generated by gen_reg_table.py from {origin}. Do not edit. */",
        f"#ifndef {upper}_TABLE_H",
        f"#define {upper}_TABLE_H",
        "",
        f"enum {prefix}_kind {{ {upper}_MAP, {upper}_SIZE }};",
        "",
        f"struct {prefix}_entry {{",
        "  const char *name;",
        "  unsigned long value;",
        f"  enum {prefix}_kind kind;",
        "};",
        "",
        f"static const struct {prefix}_entry {prefix}_table[] = {{",
    ]
    for name, value, kind in entries:
        lines.append(f'  {{"{name}", 0x{value:X}ul, {upper}_{kind.upper()}}},')
    lines += ["};", "", "#endif", ""]
    with open(args.out, "w", encoding="utf-8") as out:
        out.write("\n".join(lines))
    print(f"gen_reg_table: {len(entries)} entries")


if __name__ == "__main__":
    main()
