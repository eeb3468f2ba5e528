#!/usr/bin/env python3
"""Count the cells, flops and macros of each unit in a flat netlist.

Usage: netlist_units.py NETLIST [GROUPS]

Registers and macros keep their hierarchical names in the netlist, and a unit
is the first part of such a name (u_pkt_buf in u_pkt_buf.u_lists.mem[3]). A
logic cell has a made-up name, so it is counted with the unit of the first
register or macro that it feeds, found by a walk back from their inputs.
Cells that feed only output ports count under "ports". Flops are the ASAP7
registers (DFF*, DHL*, DLL*, SDF*), and macros the fakeram and fakeregfile
instances. With GROUPS, the largest register groups of each unit follow the
table, with bit and row indexes folded into [*]. Exits 1 when the netlist
holds no instance or an instance cannot be read.
"""

import collections
import re
import sys

INSTANCE = re.compile(r"^\s*([A-Za-z_][A-Za-z0-9_]*)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\($")
CONNECTION = re.compile(r"^\s*\.(\w+)\((.*)\),?$")
OUTPUT_PINS = {"Y", "Q", "QN", "CON", "SN", "rdata_out", "rd_out"}
FLOP = re.compile(r"^(DFF|DHL|DLL|SDF)")
MACRO = re.compile(r"^fake(ram|regfile)")
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "endmodule"}


def unit_of(name, module, top):
    name = name.lstrip("\\").rstrip()
    if module != top:
        return module
    return name.split(".", 1)[0] if "." in name else None


def nets_of(expression):
    expression = expression.strip()
    if expression.startswith("{") and expression.endswith("}"):
        expression = expression[1:-1]
    return [net.strip() for net in expression.split(",") if net.strip()]


def read_netlist(path):
    """Instances as (module, master, name, input nets, output nets), and the
    name of the last module, which is the top."""
    instances = []
    module = None
    current = None
    with open(path) as netlist:
        for number, line in enumerate(netlist, 1):
            stripped = line.strip()
            if stripped.startswith("module "):
                module = stripped.split()[1].split("(")[0]
                continue
            if current is not None:
                if stripped == ");":
                    instances.append(current)
                    current = None
                    continue
                match = CONNECTION.match(line)
                if not match:
                    raise ValueError(f"{path}:{number}: cannot read '{stripped[:80]}'")
                pin, expression = match.groups()
                side = 4 if pin in OUTPUT_PINS else 3
                current[side].extend((module, net) for net in nets_of(expression))
                continue
            match = INSTANCE.match(line)
            if match and match.group(1) not in KEYWORDS:
                current = (module, match.group(1), match.group(2), [], [])
    if current is not None:
        raise ValueError(f"{path}: the last instance is not closed")
    return instances, module


def main(argv):
    if len(argv) not in (2, 3):
        print(__doc__.strip().splitlines()[2], file=sys.stderr)
        return 1
    groups_shown = int(argv[2]) if len(argv) == 3 else 0
    try:
        instances, top = read_netlist(argv[1])
    except ValueError as error:
        print(f"netlist_units: {error}", file=sys.stderr)
        return 1
    if not instances:
        print(f"netlist_units: no instance in {argv[1]}", file=sys.stderr)
        return 1

    driver = {}
    for index, instance in enumerate(instances):
        for net in instance[4]:
            driver[net] = index

    # registers and macros by name, then logic by the walk back from them
    unit = [None] * len(instances)
    kind = [""] * len(instances)
    queue = collections.deque()
    for index, (module, master, name, _, _) in enumerate(instances):
        if MACRO.match(master):
            kind[index] = "macro"
        elif FLOP.match(master):
            kind[index] = "flop"
        else:
            continue
        unit[index] = unit_of(name, module, top) or "top"
        queue.append(index)
    while queue:
        index = queue.popleft()
        for net in instances[index][3]:
            source = driver.get(net)
            if source is not None and unit[source] is None:
                unit[source] = unit[index]
                queue.append(source)

    cells = collections.Counter()
    flops = collections.Counter()
    macros = collections.Counter()
    groups = collections.defaultdict(collections.Counter)
    for index, (module, master, name, _, _) in enumerate(instances):
        owner = unit[index] or "ports"
        cells[owner] += 1
        if kind[index] == "macro":
            macros[owner] += 1
        elif kind[index] == "flop":
            flops[owner] += 1
            group = re.sub(r"\$_.*$", "", name.lstrip("\\").rstrip())
            groups[owner][re.sub(r"\[\d+\]", "[*]", group)] += 1

    print(f"{'unit':16} {'cells':>9} {'flops':>8} {'macros':>7}")
    for owner in sorted(cells, key=lambda name: -cells[name]):
        print(f"{owner:16} {cells[owner]:9d} {flops[owner]:8d} {macros[owner]:7d}")
    print(f"{'total':16} {sum(cells.values()):9d} {sum(flops.values()):8d} {sum(macros.values()):7d}")
    if groups_shown:
        for owner in sorted(groups, key=lambda name: -flops[name]):
            print(f"\n{owner}")
            for group, count in groups[owner].most_common(groups_shown):
                print(f"  {count:7d}  {group}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
