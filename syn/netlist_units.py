#!/usr/bin/env python3
"""Split a hierarchical gate netlist into its unit modules and count their cells."""

import argparse
import fnmatch
import gzip
import re
import sys
from pathlib import Path

HEADER = re.compile(r"^module\s+(\S+)\s*\(")
INSTANCE = re.compile(r"^\s+([A-Za-z_][\w$]*)\s+(\\\S+\s|[A-Za-z_][\w$\[\]]*)\s*\(\s*$")
DECLARATION = re.compile(r"^\s*(input|output|inout|wire)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+\s|[\w$]+)\s*;")
CONNECTION = re.compile(r"^\s*\.(\\\S+\s|[\w$]+)\s*\((.*)\),?\s*$")
KEYWORDS = {"input", "output", "inout", "wire", "assign", "module", "endmodule", "reg", "supply0", "supply1"}


def plain(name):
    return name.strip().lstrip("\\")


def read_liberty(paths):
    """Cell kinds and areas of the libraries: register, latch, clock gate or logic."""
    kinds, areas = {}, {}
    cell_re = re.compile(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)")
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        cell = None
        with opener(path, "rt", errors="replace") as text:
            for line in text:
                match = cell_re.match(line)
                if match:
                    cell = match.group(1)
                    kinds.setdefault(cell, "logic")
                    continue
                if cell is None:
                    continue
                stripped = line.strip()
                if stripped.startswith("ff") and re.match(r"ff\s*\(", stripped):
                    kinds[cell] = "register"
                elif re.match(r"latch\s*\(", stripped) and kinds[cell] == "logic":
                    kinds[cell] = "latch"
                elif stripped.startswith("clock_gating_integrated_cell"):
                    kinds[cell] = "clock_gate"
                elif re.match(r"function\s*:\s*\"[01]\"", stripped) and kinds[cell] == "logic":
                    kinds[cell] = "tie"
                elif re.match(r"area\s*:", stripped) and cell not in areas:
                    areas[cell] = float(stripped.split(":")[1].strip(" ;"))
    return kinds, areas


def expand(expression, widths):
    """Bits of a connection, most significant first; constants become None."""
    expression = expression.strip()
    if not expression:
        return []
    if expression.startswith("{"):
        inner = expression[1:expression.rindex("}")]
        bits = []
        for term in split_terms(inner):
            bits.extend(expand(term, widths))
        return bits
    if re.match(r"^\d*'[bhdo]", expression):
        size = int(expression.split("'")[0] or 32)
        return [None] * size
    match = re.match(r"^(\\\S+|[\w$]+)\s*(?:\[(\d+)(?::(\d+))?\])?$", expression)
    if not match:
        raise ValueError(f"connection not understood: {expression[:80]}")
    name = plain(match.group(1))
    if match.group(2) is None:
        msb, lsb = widths.get(name, (None, None))
        if msb is None:
            return [name]
        step = -1 if msb >= lsb else 1
        return [f"{name}[{i}]" for i in range(msb, lsb + step, step)]
    high = int(match.group(2))
    low = int(match.group(3)) if match.group(3) is not None else high
    step = -1 if high >= low else 1
    return [f"{name}[{i}]" for i in range(high, low + step, step)]


def port_bits(name, widths):
    """Bits of a port, most significant first."""
    if name not in widths:
        return [name]
    msb, lsb = widths[name]
    step = -1 if msb >= lsb else 1
    return [f"{name}[{i}]" for i in range(msb, lsb + step, step)]


def split_terms(text):
    terms, depth, start = [], 0, 0
    for index, char in enumerate(text):
        if char == "{":
            depth += 1
        elif char == "}":
            depth -= 1
        elif char == "," and depth == 0:
            terms.append(text[start:index])
            start = index + 1
    terms.append(text[start:])
    return [term for term in terms if term.strip()]


class Module:
    def __init__(self, name, first_line):
        self.name = name
        self.first_line = first_line
        self.last_line = first_line
        self.ports = {}
        self.widths = {}
        self.cells = {}
        self.instances = []


def read_netlist(path, top):
    """Modules with their ports and cell counts, and the instances of the top with their pins."""
    modules = {}
    current = None
    pending = None
    with open(path) as text:
        for number, line in enumerate(text):
            if current is None:
                match = HEADER.match(line)
                if match:
                    current = Module(match.group(1), number)
                continue
            if line.startswith("endmodule"):
                current.last_line = number
                modules[current.name] = current
                current = None
                continue
            if pending is not None:
                if line.strip().startswith(");"):
                    current.instances.append(pending)
                    pending = None
                    continue
                match = CONNECTION.match(line)
                if match:
                    pending[2][plain(match.group(1))] = match.group(2)
                continue
            match = DECLARATION.match(line)
            if match:
                kind, msb, lsb, name = match.groups()
                name = plain(name)
                if msb is not None:
                    current.widths[name] = (int(msb), int(lsb))
                if kind != "wire":
                    width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                    current.ports[name] = (kind, width)
                continue
            match = INSTANCE.match(line)
            if match and match.group(1) not in KEYWORDS:
                cell = match.group(1)
                current.cells[cell] = current.cells.get(cell, 0) + 1
                if current.name == top:
                    pending = (cell, plain(match.group(2)), {})
    if current is not None:
        sys.exit(f"{path}: module {current.name} has no end")
    return modules


def read_block_ports(path):
    """The patterns of block ports by unit, from the set block_ports list of the budget constraints."""
    text = Path(path).read_text()
    match = re.search(r"^set block_ports \{\n(.*?)^\}", text, re.S | re.M)
    if not match:
        sys.exit(f"{path}: no block_ports list")
    patterns = {}
    for line in match.group(1).splitlines():
        line = line.split("#")[0].strip()
        if line:
            unit, rest = line.split(None, 1)
            patterns[unit] = rest.strip("{} ").split()
    return patterns


def unit_module(unit, modules):
    """The module of a unit: its own name, or a variant of it that synthesis named."""
    names = [name for name in modules if name == unit or re.match(re.escape(unit) + r"(__|\$)", name)]
    return names


def module_text(path):
    """The module of a unit file without the line that names its generator."""
    text = path.read_text()
    return text[text.index("module "):]


def compare(first, second):
    """Units of two builds whose written modules are the same, line for line."""
    names = sorted(path.stem for path in Path(first).glob("*.v") if (Path(second) / path.name).exists())
    for name in names:
        other = Path(second) / f"{name}.v"
        if module_text(Path(first) / f"{name}.v") == module_text(other):
            print(f"{name:<15} identical")
        else:
            print(f"{name:<15} differs")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", nargs="?")
    parser.add_argument("--compare", nargs=2, metavar="UNITS", help="two folders of unit netlists")
    parser.add_argument("--top")
    parser.add_argument("--units", help="unit modules, separated by commas")
    parser.add_argument("--lib", action="append", default=[], help="Liberty file of standard cells")
    parser.add_argument("--macro-lib", action="append", default=[], help="Liberty file of a macro")
    parser.add_argument("--out", help="folder for the unit netlists, the table and the port list")
    parser.add_argument("--block-ports", metavar="SDC", help="constraints whose block_ports list must fit the netlist")
    args = parser.parse_args()
    if args.compare:
        compare(*args.compare)
        return
    if not (args.netlist and args.top and args.units):
        parser.error("a netlist, --top and --units are needed")

    units = [unit for unit in args.units.split(",") if unit]
    kinds, areas = read_liberty(args.lib)
    macro_kinds, macro_areas = read_liberty(args.macro_lib)
    for cell in macro_kinds:
        kinds[cell] = "macro"
    areas.update(macro_areas)
    modules = read_netlist(args.netlist, args.top)
    errors = []

    if args.top not in modules:
        sys.exit(f"{args.netlist}: no top module {args.top}")
    top = modules[args.top]

    # Units against modules
    owner = {args.top: args.top}
    for unit in units:
        names = unit_module(unit, modules)
        if len(names) != 1:
            errors.append(f"unit {unit}: {len(names)} modules in the netlist ({', '.join(names) or 'none'})")
            continue
        owner[names[0]] = unit
    for name, module in modules.items():
        if name not in owner and any(cell not in modules for cell in module.cells):
            errors.append(f"module {name} holds cells but is neither the top nor a unit")

    # Each unit module placed once, by the top; nothing else instantiates modules
    placed = {}
    for name, module in modules.items():
        for cell, count in module.cells.items():
            if cell in modules:
                if name != args.top:
                    errors.append(f"module {name} instantiates module {cell}")
                placed[cell] = placed.get(cell, 0) + count
    for name in owner:
        if name != args.top and placed.get(name, 0) != 1:
            errors.append(f"unit module {name} is placed {placed.get(name, 0)} times")

    unknown = sorted({cell for module in modules.values() for cell in module.cells
                      if cell not in modules and cell not in kinds})
    if unknown:
        errors.append(f"cells of no library: {', '.join(unknown[:10])}")

    # Counts
    rows = []
    totals = {"cells": 0, "registers": 0, "macros": 0, "clock_gates": 0, "area": 0.0}
    for name in [args.top] + [n for n in owner if n != args.top]:
        module = modules[name]
        row = {"unit": owner[name], "module": name, "cells": 0, "registers": 0, "macros": 0,
               "clock_gates": 0, "area": 0.0}
        for cell, count in module.cells.items():
            if cell in modules:
                continue
            kind = kinds.get(cell, "logic")
            row["cells"] += count
            row["area"] += areas.get(cell, 0.0) * count
            if kind == "register":
                row["registers"] += count
            elif kind == "macro":
                row["macros"] += count
            elif kind == "clock_gate":
                row["clock_gates"] += count
        for key in totals:
            totals[key] += row[key]
        rows.append(row)

    lines = [f"{'unit':<15} {'module':<20} {'cells':>9} {'registers':>9} {'macros':>6} {'gates':>5} {'area um2':>10}"]
    for row in rows:
        lines.append(f"{row['unit']:<15} {row['module']:<20} {row['cells']:>9,} {row['registers']:>9,} "
                     f"{row['macros']:>6} {row['clock_gates']:>5} {row['area']:>10,.1f}")
    lines.append(f"{'total':<15} {'':<20} {totals['cells']:>9,} {totals['registers']:>9,} "
                 f"{totals['macros']:>6} {totals['clock_gates']:>5} {totals['area']:>10,.1f}")
    table = "\n".join(lines)
    print(table)

    # Ports of each unit: at a port of the block, at another unit, or at the top's own logic
    top_ports = set()
    for name, (kind, width) in top.ports.items():
        top_ports.update(expand(name, top.widths))
    net_pins = {}
    unit_pins = []
    for cell, instance, pins in top.instances:
        if cell not in modules:
            # Tie cells in the top give constant inputs to a unit
            source = "constant" if kinds.get(cell) == "tie" else "top"
            for pin, expression in pins.items():
                for bit in expand(expression, top.widths):
                    if bit is not None:
                        net_pins.setdefault(bit, set()).add((source, instance, "any"))
            continue
        module = modules[cell]
        for pin, expression in pins.items():
            if pin not in module.ports:
                errors.append(f"{instance}: pin {pin} is no port of {cell}")
                continue
            bits = expand(expression, top.widths)
            unit_pins.append((owner.get(cell, cell), pin, module.ports[pin], bits))
            names = port_bits(pin, module.widths)
            if len(names) != len(bits):
                errors.append(f"{instance}: pin {pin} has {len(bits)} bits for a port of {len(names)}")
                continue
            for bit, name in zip(bits, names):
                if bit is not None:
                    net_pins.setdefault(bit, set()).add((owner.get(cell, cell), name, module.ports[pin][0]))
    port_lines = []
    block_patterns = read_block_ports(args.block_ports) if args.block_ports else None
    for unit, pin, (direction, width), bits in unit_pins:
        peers = set()
        for bit in bits:
            if bit is None:
                peers.add("constant")
                continue
            # An input names its driver, an output its readers
            facing = "output" if direction == "input" else "input"
            others = {peer for peer in net_pins.get(bit, ())
                      if peer[0] != unit and peer[2] in (facing, "any")}
            if bit in top_ports:
                peers.add("block")
            elif not others:
                peers.add("open")
            for other_unit, _, _ in others:
                peers.add(other_unit)
        port_lines.append(f"{unit}\t{pin}\t{direction}\t{width}\t{','.join(sorted(peers))}")
        if block_patterns is not None:
            named = any(fnmatch.fnmatchcase(pin, pattern) for pattern in block_patterns.get(unit, []))
            if pin != "clk" and named != ("block" in peers) and peers != {"constant"}:
                errors.append(f"{unit} port {pin} is {'' if named else 'not '}named a block port, "
                              f"but it meets {', '.join(sorted(peers))}")

    if args.out:
        out = Path(args.out)
        (out / "units").mkdir(parents=True, exist_ok=True)
        with open(args.netlist) as text:
            content = text.readlines()
        header = content[0] if content and content[0].startswith("/*") else ""
        for name, unit in owner.items():
            module = modules[name]
            (out / "units" / f"{unit}.v").write_text(
                header + "".join(content[module.first_line:module.last_line + 1]))
        (out / "units.txt").write_text(table + "\n")
        net_lines = []
        for bit, pins in sorted(net_pins.items()):
            drivers = sorted(f"{u}/{n}" for u, n, d in pins if d == "output")
            readers = sorted(f"{u}/{n}" for u, n, d in pins if d == "input")
            drivers.extend(sorted({u for u, _, _ in pins if u in ("top", "constant")}))
            if bit in top_ports:
                (readers if top.ports[bit.split("[")[0]][0] == "output" else drivers).append("block")
            net_lines.append(f"{bit}\t{' '.join(drivers)}\t{' '.join(readers)}")
        (out / "unit_nets.tsv").write_text("net\tdrivers\treaders\n" + "\n".join(net_lines) + "\n")
        (out / "unit_ports.tsv").write_text("unit\tport\tdirection\twidth\tpeers\n" + "\n".join(port_lines) + "\n")

    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    if errors:
        sys.exit(1)
    print(f"every cell of {args.top} lies in the top or in one of {len(owner) - 1} unit modules")


if __name__ == "__main__":
    main()
