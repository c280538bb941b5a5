#!/usr/bin/env python3
"""Split a hierarchical netlist into its unit modules and list the nets between them."""

import argparse
import fnmatch
import json
import re
import sys
from pathlib import Path


def bit_names(name, port):
    """Bit names of a port, lowest first, as the timer names them."""
    bits = port["bits"]
    if len(bits) == 1 and "offset" not in port:
        return [name]
    offset = port.get("offset", 0)
    indexes = range(offset + len(bits) - 1, offset - 1, -1) if port.get("upto") else range(offset, offset + len(bits))
    return [f"{name}[{index}]" for index in indexes]


def block_port_patterns(sdc):
    match = re.search(r"^set block_ports \{\n(.*?)^\}", Path(sdc).read_text(), re.S | re.M)
    if not match:
        sys.exit(f"{sdc}: no block_ports list")
    rows = (line.split("#")[0].replace("{", " ").replace("}", " ").split() for line in match.group(1).splitlines())
    return {row[0]: row[1:] for row in rows if row}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path)
    parser.add_argument("json", type=Path, help="the netlist as synthesis writes it in JSON")
    parser.add_argument("--top", required=True)
    parser.add_argument("--units", required=True, help="unit modules, separated by commas")
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--block-ports", metavar="SDC", help="constraints whose block_ports list must fit the netlist")
    args = parser.parse_args()
    units = args.units.split(",")
    modules = json.loads(args.json.read_text())["modules"]
    errors = []

    # Modules: the top, the units, and library cells
    if args.top not in modules:
        sys.exit(f"{args.netlist}: no top module {args.top}")
    library = {name for name, module in modules.items() if module.get("attributes", {}).get("blackbox")}
    errors += [f"unit {unit} is no module of the netlist" for unit in units if unit not in modules]
    for name, module in modules.items():
        if name in library:
            continue
        if name not in units and name != args.top:
            errors.append(f"module {name} is neither the top nor a unit")
        for cell in module["cells"].values():
            if cell["type"] not in modules:
                errors.append(f"cell {cell['type']} in {name} is of no library")
            elif cell["type"] not in library and name != args.top:
                errors.append(f"module {name} instantiates module {cell['type']}")
    top = modules[args.top]
    placed = [cell["type"] for cell in top["cells"].values() if cell["type"] in units]
    errors += [f"unit {unit} is placed {placed.count(unit)} times" for unit in units if placed.count(unit) != 1]

    # Drivers and readers of every net of the top; constants stand for the
    # tie cells, which have no input
    drivers, readers = {}, {}
    for name, port in top["ports"].items():
        for bit in port["bits"]:
            (drivers if port["direction"] == "input" else readers).setdefault(bit, []).append("block")
    unit_ports = []
    for cell in top["cells"].values():
        directions = cell.get("port_directions", {})
        if cell["type"] in units:
            for pin, bits in cell["connections"].items():
                unit_ports.append((cell["type"], pin, directions[pin], bits))
                port = modules[cell["type"]]["ports"][pin]
                for bit, bit_name in zip(bits, bit_names(pin, port)):
                    if isinstance(bit, str):
                        continue
                    side = drivers if directions[pin] == "output" else readers
                    side.setdefault(bit, []).append(f"{cell['type']}/{bit_name}")
            continue
        source = "top" if "input" in directions.values() else "constant"
        for pin, bits in cell["connections"].items():
            if directions.get(pin) == "output":
                for bit in bits:
                    drivers.setdefault(bit, []).append(source)
    net_names = {}
    for name, net in top["netnames"].items():
        for bit, bit_name in zip(net["bits"], bit_names(name, net)):
            net_names.setdefault(bit, bit_name)

    # Unit ports named as ports of the block must reach one, and the others not
    if args.block_ports:
        patterns = block_port_patterns(args.block_ports)
        for unit, pin, direction, bits in unit_ports:
            named = any(fnmatch.fnmatchcase(pin, pattern) for pattern in patterns.get(unit, []))
            meets_block = any("block" in drivers.get(bit, []) + readers.get(bit, []) for bit in bits)
            constant = all(bit in ("0", "1") or drivers.get(bit) == ["constant"] for bit in bits)
            if pin != "clk" and named != meets_block and not constant:
                errors.append(f"{unit} port {pin} is {'' if named else 'not '}named a block port, "
                              f"but {'reaches' if meets_block else 'misses'} the ports of the block")
            others = {reader.split("/")[0] for bit in bits for reader in readers.get(bit, []) if "/" in reader}
            if direction == "output" and meets_block and others - {unit}:
                errors.append(f"{unit} output {pin} drives a port of the block and {', '.join(sorted(others))}")

    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    if errors:
        sys.exit(1)

    # Each module alone, behind the netlist's first line
    (args.out / "units").mkdir(parents=True, exist_ok=True)
    for old in (args.out / "units").glob("*.v"):
        old.unlink()
    text = args.netlist.read_text()
    header = text[:text.index("\n") + 1] if text.startswith("/*") else ""
    for match in re.finditer(r"^module (\S+?)\s*\(.*?^endmodule\n?", text, re.S | re.M):
        if match.group(1) in units or match.group(1) == args.top:
            (args.out / "units" / f"{match.group(1)}.v").write_text(header + match.group(0))
    missing = [name for name in units + [args.top] if not (args.out / "units" / f"{name}.v").exists()]
    if missing:
        sys.exit(f"{args.netlist}: no text of module {', '.join(missing)}")

    rows = sorted(f"{net_names.get(bit, f'n{bit}')}\t{' '.join(drivers.get(bit, []))}\t{' '.join(readers.get(bit, []))}"
                  for bit in set(drivers) | set(readers)
                  if any("/" in end for end in drivers.get(bit, []) + readers.get(bit, [])))
    (args.out / "unit_nets.tsv").write_text("net\tdrivers\treaders\n" + "\n".join(rows) + "\n")
    print(f"every cell of {args.top} lies in the top or in one of {len(units)} unit modules")


if __name__ == "__main__":
    main()
