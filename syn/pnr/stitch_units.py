#!/usr/bin/env python3
"""Put the routed unit netlists in place of the synthesized units under a build's top."""

import argparse
import re
import sys
from pathlib import Path

MODULE = re.compile(r"^[ \t]*module\s+(\\\S+|[A-Za-z_][\w$]*).*?^[ \t]*endmodule\b.*?$\n?", re.S | re.M)


def modules(path):
    """The modules of a netlist in file order, as (name, text)."""
    if not path.is_file():
        raise ValueError(f"no netlist at {path}")
    text = path.read_text()
    found = [(match.group(1), match.group(0)) for match in MODULE.finditer(text)]
    if len(found) != len(re.findall(r"^[ \t]*module\s", text, re.M)):
        raise ValueError(f"a module in {path} has no endmodule")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True, help="top module of the build")
    parser.add_argument("--netlist", type=Path, required=True, help="hierarchical netlist of synthesis")
    parser.add_argument("--output", type=Path, required=True)
    parser.add_argument("routed", type=Path, nargs="+", help="routed netlist of each unit")
    args = parser.parse_args()
    try:
        routed = {}
        for path in args.routed:
            if not path.is_file():
                raise ValueError(f"no routed netlist at {path}: lay out every unit first")
            found = modules(path)
            if [name for name, _ in found] != [path.stem]:
                raise ValueError(f"{path} holds {', '.join(name for name, _ in found) or 'no module'}, "
                                 f"not {path.stem} alone")
            routed[path.stem] = found[0][1]
        synthesized = modules(args.netlist)
        names = [name for name, _ in synthesized]
        if args.top not in names:
            raise ValueError(f"no module {args.top} in {args.netlist}")
        kept = [text for name, text in synthesized if name not in routed]
        for name in routed:
            if names.count(name) > 1:
                raise ValueError(f"module {name} appears {names.count(name)} times in {args.netlist}")
            if not any(re.search(rf"^\s*{re.escape(name)}\s", text, re.M) for text in kept):
                raise ValueError(f"no instance of {name} under {args.top}")
    except ValueError as error:
        print(f"FAIL: {error}")
        return 1

    args.output.write_text("".join(text + "\n" for text in kept + list(routed.values())))
    print(f"{args.output}: {args.top} with {len(routed)} routed units and {len(kept) - 1} other synthesized modules")
    return 0


if __name__ == "__main__":
    sys.exit(main())
