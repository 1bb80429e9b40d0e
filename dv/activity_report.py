#!/usr/bin/env python3
# ============================================================================
# activity_report.py : flops clocked in every cycle, by module
# ============================================================================
"""Group the flops that the heartbeat activity test found clocked in every
cycle by the RTL module and register they come from.

The input holds one probe path a line, as the test writes it. Module names
are found by walking the instance path through the instantiations in the
RTL sources. With the netlist, each flop is also sorted by its clock: a
flop whose clock does not come from a clock gate cell has no gate, and the
cell kind in its instance name tells whether the register had an enable.
"""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

MODULE = re.compile(r"^\s*(?:module|interface)\s+(\w+)", re.M)
INSTANCE_START = re.compile(r"\b(hsm_\w+)\s*(#\s*)?")


def skip_parens(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index + 1
    return len(text)


def instances(root):
    """Map (parent module, instance name) to the child module."""
    table = {}
    for path in sorted(root.rglob("*.sv")):
        text = re.sub(r"//.*", "", path.read_text(errors="replace"))
        modules = [(match.start(), match.group(1)) for match in MODULE.finditer(text)]
        for match in INSTANCE_START.finditer(text):
            child = match.group(1)
            position = match.end()
            if match.group(2):
                if position >= len(text) or text[position] != "(":
                    continue
                position = skip_parens(text, position)
            name = re.match(r"\s*(\w+)\s*(\[[^\]]*\]\s*)?\(", text[position:])
            if not name:
                continue
            owners = [module for start, module in modules if start < match.start()]
            if owners:
                table[(owners[-1], name.group(1))] = child
    return table


def split_path(line, scope):
    """Instance components and register name of one probe path."""
    path = line.strip()
    if scope in path:
        path = path.split(scope, 1)[1]
    path = re.sub(r"\.u_activity$", "", path.strip())
    path = path.lstrip("\\").strip()
    path = re.sub(r"\$_\w+$", "", path)
    return path.split(".")


FLOP = re.compile(r"^\s*(DFF\w*)\s+(\\\S+|[\w$]+)\s*\((.*?)\);", re.M | re.S)
GATE = re.compile(r"^\s*(ICG\w*)\s+(\\\S+|[\w$]+)\s*\((.*?)\);", re.M | re.S)
CLOCK_PIN = re.compile(r"\.CLK\(\s*([^)]*?)\s*\)")
GATED_PIN = re.compile(r"\.GCLK\(\s*([^)]*?)\s*\)")


def clean_name(name):
    name = name.strip().lstrip("\\").strip()
    return re.sub(r"\$_\w+$", "", name)


def flop_clocks(netlist):
    """Map each flop instance to whether a clock gate cell drives it, and its kind."""
    text = netlist.read_text(errors="replace")
    gated_nets = set()
    for match in GATE.finditer(text):
        pin = GATED_PIN.search(match.group(3))
        if pin:
            gated_nets.add(pin.group(1))
    table = {}
    for match in FLOP.finditer(text):
        name = match.group(2).strip().lstrip("\\").strip()
        pin = CLOCK_PIN.search(match.group(3))
        gated = bool(pin) and pin.group(1) in gated_nets
        kind = re.search(r"\$_(\w+)$", name)
        enable = bool(kind) and "E_" in kind.group(1)
        table[clean_name(name)] = (gated, enable)
    return table


def category(entry):
    if entry is None:
        return "unknown clock"
    gated, enable = entry
    if gated:
        return "gate open"
    return "enable, no gate" if enable else "no enable"


def resolve(parts, table, top):
    module = top
    instance = []
    for index, part in enumerate(parts[:-1]):
        base = re.sub(r"\[.*$", "", part)
        if (module, base) in table:
            module = table[(module, base)]
            instance.append(part)
        elif base.startswith("g_"):
            instance.append(part)
        else:
            return module, ".".join(instance), ".".join(parts[index:])
    return module, ".".join(instance), parts[-1]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("always", type=Path, help="probe paths, one a line")
    parser.add_argument("--rtl", type=Path, default=Path("rtl"), help="RTL source folder")
    parser.add_argument("--top", default="hsm_top")
    parser.add_argument("--scope", default="u_netlist.", help="path part in front of the netlist")
    parser.add_argument("--netlist", type=Path, help="netlist, to sort flops by their clock")
    args = parser.parse_args()

    if not args.always.exists():
        sys.exit(f"activity_report: {args.always} not found, the netlist run did not finish")
    table = instances(args.rtl)
    clocks = flop_clocks(args.netlist) if args.netlist else {}
    registers = defaultdict(lambda: defaultdict(int))
    kinds = defaultdict(int)
    total = 0
    probed = None
    status = 0
    for line in args.always.read_text().splitlines():
        header = re.match(r"# probed (\d+) flops", line)
        if header:
            probed = int(header.group(1))
        if not line.strip() or line.startswith("#"):
            continue
        parts = split_path(line, args.scope)
        kind = category(clocks.get(".".join(parts))) if clocks else "-"
        module, instance, register = resolve(parts, table, args.top)
        register = re.sub(r"\[\d+\]", "[]", register)
        registers[(module, instance, kind)][register] += 1
        kinds[kind] += 1
        total += 1

    print(f"{total} flops clocked in every cycle")
    if clocks:
        ungated = sum(1 for gated, _ in clocks.values() if not gated)
        print(f"{len(clocks)} flops in the netlist, {ungated} of them without a clock gate cell")
        for kind in sorted(kinds):
            print(f"  {kind:20} {kinds[kind]:7}")
        if probed != len(clocks):
            print(f"activity_report: the test probed {probed} flops, the netlist holds {len(clocks)}")
            status = 1
    print()
    by_module = defaultdict(int)
    for (module, _, _), names in registers.items():
        by_module[module] += sum(names.values())
    for module in sorted(by_module, key=lambda name: -by_module[name]):
        print(f"{module:28} {by_module[module]:7}")
    print()
    for (module, instance, kind) in sorted(registers):
        for register, count in sorted(registers[(module, instance, kind)].items()):
            print(f"{module:24} {instance or '-':36} {register:36} {kind:16} {count:6}")
    return status


if __name__ == "__main__":
    sys.exit(main())
