#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys

MODULE = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)")
END = re.compile(r"^\s*endmodule\b")
INSTANCE = re.compile(r"^(\s*)(\\\S+|[A-Za-z_][\w$]*)(\s+)(\\\S+\s|[A-Za-z_][\w$]*)(\s*\()")
BOX_NOTE = re.compile(r"^//\s*(\S+):\s*(\S+)\s*#\((.*)\)\s*$")
PARAMETER = re.compile(r"\.(\w+)\((\d+)'([bdh])([0-9a-fA-F]+)\)")
BASES = {"b": 2, "d": 10, "h": 16}


def stop(text):
    sys.exit(f"equiv_hier: {text}")


def read_modules(path):
    modules = {}
    order = []
    name = None
    lines = []
    with open(path) as netlist:
        for line in netlist:
            if name is None:
                match = MODULE.match(line)
                if match:
                    name = match.group(1)
                    lines = [line]
                continue
            lines.append(line)
            if END.match(line):
                if name in modules:
                    stop(f"module {name} is written twice in {path}")
                modules[name] = lines
                order.append(name)
                name = None
    if name is not None:
        stop(f"module {name} has no endmodule in {path}")
    if not modules:
        stop(f"no module in {path}")
    return modules, order


# Instances of the given modules in a module body, as {instance: module}
def instances(lines, wanted):
    found = {}
    for line in lines[1:]:
        match = INSTANCE.match(line)
        if match and wanted(match.group(2)):
            name = match.group(4).strip()
            if name in found:
                stop(f"instance {name} is written twice")
            found[name] = match.group(2)
    return found


def unit_of(module, units):
    for unit in units:
        if re.fullmatch(re.escape(unit) + r"(__[0-9a-f]+|\$\w+)?", module):
            return unit
    return None


def box_notes(path):
    notes = {}
    with open(path) as boxes:
        for line in boxes:
            match = BOX_NOTE.match(line.strip())
            if match:
                notes[match.group(1)] = (match.group(2), match.group(3))
    return notes


# The kept modules below one module of the netlist are paired with the boxes of its reference that
# stand at the same instances, and take the RTL module and parameters of those boxes.
def pair_children(modules, module, reference_dir, units):
    kept = instances(modules[module], lambda cell: cell in modules and unit_of(cell, units))
    reference, _ = read_modules(f"{reference_dir}/ref.v")
    if len(reference) != 1:
        stop(f"the reference in {reference_dir} holds more than one module")
    notes = box_notes(f"{reference_dir}/ref.v.boxes")
    body = next(iter(reference.values()))
    boxed = instances(body, lambda cell: unit_of(cell, units) is not None)
    if set(kept) != set(boxed):
        stop(f"instances below {module} differ between netlist and reference: "
             + " ".join(sorted(set(kept) ^ set(boxed))))
    pairs = {}
    for instance in sorted(kept):
        child = kept[instance]
        box = boxed[instance]
        if box in notes:
            rtl_module, text = notes[box]
            values = [f"{name}={int(value, BASES[base])}"
                      for name, _, base, value in PARAMETER.findall(text)]
            if len(values) != text.count("."):
                stop(f"parameters of {box} not read: {text}")
        else:
            rtl_module, values = box, []
        if unit_of(child, units) != rtl_module:
            stop(f"instance {instance} is {child} in the netlist and {rtl_module} in the reference")
        entry = (box, rtl_module, " ".join(values))
        if pairs.setdefault(child, entry) != entry:
            stop(f"netlist module {child} stands for two sets of parameters")
    return pairs


# One module with the modules below it down to the kept ones, whose instances are renamed to the
# boxes they were paired with
def write_level(modules, order, module, pairs, path):
    level = []
    stack = [module]
    while stack:
        current = stack.pop()
        if current in level:
            continue
        level.append(current)
        stack.extend(cell for cell in instances(modules[current], lambda cell: cell in modules).values()
                     if cell not in pairs)
    with open(path, "w") as output:
        for name in order:
            if name not in level:
                continue
            for line in modules[name]:
                match = INSTANCE.match(line)
                if match and match.group(2) in pairs:
                    line = match.group(1) + pairs[match.group(2)][0] + line[match.end(2):]
                output.write(line)
            output.write("\n")


# Values go into a shell command, where the '$' of a module variant (m$1) is escaped
def run(command, values):
    for key, value in values.items():
        command = command.replace("{" + key + "}", value.replace("$", "\\$"))
    return subprocess.run(command, shell=True, stdin=subprocess.DEVNULL).returncode


def verdict(work):
    try:
        with open(f"{work}/verdict.txt") as text:
            return text.readline().strip()
    except OSError:
        return f"FAIL {work}: no verdict written"


# Every kept module is proved against its RTL module at the parameters of its instance, with the
# kept modules below it as boxes, from the top down. The top and the modules of --power-up run
# from power-up without a reset.
def prove(args):
    modules, order = read_modules(args.netlist)
    units = args.units.split()
    if args.top not in modules:
        stop(f"no module {args.top} in {args.netlist}")
    lines = []
    queue = [(args.top, args.top, "")]
    done = set()
    while queue:
        module, rtl_module, parameters = queue.pop(0)
        if module in done:
            continue
        done.add(module)
        work = f"{args.work}/{module.replace('$', '_')}"
        values = {"work": f"{work}/reference", "module": rtl_module, "parameters": parameters,
                  "netlist": args.netlist, "netlist_module": module, "boxes": args.units}
        if run(args.reference, values) != 0:
            lines.append(verdict(f"{work}/reference"))
            continue
        pairs = pair_children(modules, module, f"{work}/reference/in", units)
        write_level(modules, order, module, pairs, f"{work}/level.v")
        values.update(work=f"{work}/proof", netlist=f"{work}/level.v")
        with open(f"{work}/boxes.txt", "w") as listing:
            for child, (box, child_rtl, child_parameters) in pairs.items():
                print(child, box, child_rtl, child_parameters, file=listing)
        from_power_up = module == args.top or unit_of(module, args.power_up.split()) is not None
        run(args.top_proof if from_power_up else args.unit_proof, values)
        lines.append(verdict(f"{work}/proof"))
        queue.extend((child, child_rtl, child_parameters)
                     for child, (_, child_rtl, child_parameters) in pairs.items())
    missing = [name for name in modules if unit_of(name, units) and name not in done]
    for name in missing:
        lines.append(f"FAIL {name}: kept module not reached from {args.top}")
    with open(f"{args.work}/summary.txt", "w") as summary:
        summary.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    if any(not line.startswith("PASS ") for line in lines):
        sys.exit(1)


def main():
    parser = argparse.ArgumentParser(description="Prove a netlist with kept modules level by level")
    actions = parser.add_subparsers(dest="action", required=True)
    step = actions.add_parser("prove", help="every kept module with the kept modules below as boxes")
    step.add_argument("--netlist", required=True)
    step.add_argument("--top", required=True)
    step.add_argument("--units", required=True, help="the kept modules")
    step.add_argument("--work", required=True)
    step.add_argument("--reference", required=True, help="command that writes a reference")
    step.add_argument("--top-proof", required=True, help="command that proves the top")
    step.add_argument("--unit-proof", required=True, help="command that proves a kept module")
    step.add_argument("--power-up", default="", help="kept modules proved from power-up")
    step.set_defaults(run=prove)
    args = parser.parse_args()
    args.run(args)


if __name__ == "__main__":
    main()
