#!/usr/bin/env python3
"""Prepare the equivalence inputs for a netlist from which synthesis removed unread macros."""

import argparse
import gzip
import re
import shutil
from pathlib import Path

INSTANCE = re.compile(r"^\s*(fake\w+)\s+\\?(\S+)\s+\(")
READ_PIN = re.compile(r"\.(?:rdata_out|rd_out)\(([^()]*)\)")
WIDTH = re.compile(r"x(\d+)$")


def read_text(path):
    data = path.read_bytes()
    return gzip.decompress(data).decode() if data[:2] == b"\x1f\x8b" else data.decode()


def instances(text):
    return {found.group(2) for found in map(INSTANCE.match, text.splitlines()) if found}


def drop_instances(text, names):
    """Replace the instances in names by an assign of x to their read data."""
    lines = text.splitlines(keepends=True)
    kept = []
    index = 0
    while index < len(lines):
        found = INSTANCE.match(lines[index])
        if not found or found.group(2) not in names:
            kept.append(lines[index])
            index += 1
            continue

        # An instance runs to the line that ends in ');'
        block = lines[index]
        while not block.rstrip().endswith(");"):
            index += 1
            block += lines[index]
        index += 1
        width = int(WIDTH.search(found.group(1)).group(1))
        net = READ_PIN.search(block).group(1).strip()
        kept.append(f"  assign {net} = {width}'b{'x' * width};\n")
    return "".join(kept)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reference")
    parser.add_argument("netlist")
    parser.add_argument("stages")
    parser.add_argument("out", help="folder for ref.v, ref.v.boxes, stages and dropped_boxes.txt")
    args = parser.parse_args()

    reference = Path(args.reference)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    ref_text = read_text(reference)
    dropped = instances(ref_text) - instances(read_text(Path(args.netlist)))
    (out / "dropped_boxes.txt").write_text("".join(f"{name}\n" for name in sorted(dropped)))
    (out / "ref.v").write_text(drop_instances(ref_text, dropped) if dropped else ref_text)
    shutil.copy(str(reference) + ".boxes", out / "ref.v.boxes")

    # Stages that still hold such a macro leave the ladder. Their text is
    # packed by lines that repeat the one above, so it cannot be edited.
    stages = Path(args.stages)
    shutil.copytree(stages, out / "stages")
    ladder = []
    for line in (stages / "ladder.txt").read_text().splitlines(keepends=True):
        fields = line.split("\t")
        if fields[0] == "stage" and dropped & instances(read_text(stages / fields[2])):
            (out / "stages" / fields[2]).unlink()
            continue
        ladder.append(line)
    (out / "stages" / "ladder.txt").write_text("".join(ladder))
    print(f"{len(dropped)} macros that the netlist lacks are left unknown in the reference")


if __name__ == "__main__":
    main()
