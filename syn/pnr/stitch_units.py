#!/usr/bin/env python3
"""Put the routed unit netlists in place of the synthesized units under a build's top."""

import argparse
import re
import sys
from pathlib import Path

MODULE = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)")
END = re.compile(r"^\s*endmodule\b")


def modules(path):
    """Return the modules of a netlist in file order, as (name, text)."""
    found = []
    name = None
    lines = []
    for line in path.read_text().splitlines(keepends=True):
        if name is None:
            match = MODULE.match(line)
            if match:
                name = match.group(1)
                lines = [line]
            continue
        lines.append(line)
        if END.match(line):
            found.append((name, "".join(lines)))
            name = None
    if name is not None:
        raise ValueError(f"module {name} in {path} has no endmodule")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True, help="top module of the build")
    parser.add_argument("--netlist", type=Path, required=True, help="hierarchical netlist of synthesis")
    parser.add_argument("--output", type=Path, required=True)
    parser.add_argument("routed", type=Path, nargs="+", help="routed netlist of each unit")
    args = parser.parse_args()

    try:
        if not args.netlist.is_file():
            raise ValueError(f"no synthesized netlist at {args.netlist}")
        routed = {}
        for path in args.routed:
            if not path.is_file():
                raise ValueError(f"no routed netlist at {path}: lay out every unit first")
            found = modules(path)
            if len(found) != 1:
                raise ValueError(f"{path} holds {len(found)} modules, not one")
            name, text = found[0]
            if name != path.stem:
                raise ValueError(f"{path} holds module {name}, not {path.stem}")
            routed[name] = text

        synthesized = modules(args.netlist)
        names = [name for name, _ in synthesized]
        if args.top not in names:
            raise ValueError(f"no module {args.top} in {args.netlist}")
        kept = [(name, text) for name, text in synthesized if name not in routed]
        for name in routed:
            if names.count(name) > 1:
                raise ValueError(f"module {name} appears {names.count(name)} times in {args.netlist}")
            instance = re.compile(rf"^\s*{re.escape(name)}\s", re.MULTILINE)
            if not any(instance.search(text) for _, text in kept):
                raise ValueError(f"no instance of {name} under {args.top}")
    except ValueError as error:
        print(f"FAIL: {error}")
        return 1

    with args.output.open("w") as out:
        for _, text in kept:
            out.write(text + "\n")
        for text in routed.values():
            out.write(text + "\n")
    print(f"{args.output}: {args.top} with {len(routed)} routed units "
          f"and {len(kept) - 1} other synthesized modules")
    return 0


if __name__ == "__main__":
    sys.exit(main())
