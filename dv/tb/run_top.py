#!/usr/bin/env python3
"""Build the requester top in Verilator and run cocotb test modules on it."""

import argparse
import os
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

REPO = Path(__file__).resolve().parents[2]
TB = Path(__file__).resolve().parent


def read_file_list(path):
    sources, includes, defines = [], [], []
    for raw in path.read_text().splitlines():
        line = raw.split("//")[0].strip()
        if not line or line.startswith("#"):
            continue
        if line.startswith("+incdir+"):
            for folder in line[len("+incdir+"):].split("+"):
                if folder:
                    includes.append(resolve(folder, path))
        elif line.startswith("+define+"):
            defines.extend(item for item in line[len("+define+"):].split("+") if item)
        elif line.startswith("-f") or line.startswith("-F"):
            nested = resolve(line[2:].strip(), path)
            more = read_file_list(nested)
            sources += more[0]
            includes += more[1]
            defines += more[2]
        elif not line.startswith("-"):
            sources.append(resolve(line, path))
    return sources, includes, defines


def in_build(checker, units):
    return not checker.stem.endswith("_chk") or checker.stem.removesuffix("_chk") in units


def resolve(name, list_file):
    for base in (REPO, list_file.parent):
        candidate = (base / name).resolve()
        if candidate.exists():
            return candidate
    raise FileNotFoundError(f"{name} listed in {list_file} not found")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(REPO / "build" / "tb"))
    parser.add_argument("--module", default="test_top")
    parser.add_argument("--testcase", default=None, nargs="*")
    parser.add_argument("--random-init", action="store_true")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--no-checkers", action="store_true")
    parser.add_argument("--file-list", default=str(REPO / "rtl" / "atl_requester.f"))
    args = parser.parse_args()

    sources, includes, defines = read_file_list(Path(args.file_list))
    if not args.no_checkers:
        checker_list = REPO / "rtl" / "atl_checkers.f"
        more = read_file_list(checker_list)
        # A checker binds to its unit, so only checkers of units in this build are
        # taken. Files shared by the checkers are always taken.
        units = {source.stem for source in sources}
        sources += [source for source in more[0]
                    if source not in sources and in_build(source, units)]
        includes += more[1]
        defines += more[2]

    build_args = ["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-O2"]
    plusargs = []
    flavor = "default"
    if args.random_init:
        build_args += ["--x-assign", "unique", "--x-initial", "unique"]
        plusargs += ["+verilator+rand+reset+2", f"+verilator+seed+{args.seed}"]
        flavor = "random_init"

    build_dir = Path(args.build) / flavor
    python_path = [str(TB), str(REPO / "dv" / "model")]
    sys.path[:0] = python_path
    os.environ["PYTHONPATH"] = os.pathsep.join(python_path + [os.environ.get("PYTHONPATH", "")])
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        includes=includes,
        defines={item.split("=")[0]: (item.split("=")[1] if "=" in item else 1) for item in defines},
        hdl_toplevel="atl_requester_top",
        build_args=build_args,
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        test_module=args.module,
        hdl_toplevel="atl_requester_top",
        testcase=args.testcase,
        plusargs=plusargs,
        build_dir=build_dir,
        test_dir=build_dir,
        results_xml=f"results_{args.module}.xml",
        extra_env={"ATL_SEED": str(args.seed), "PYTHONUNBUFFERED": "1"},
        seed=args.seed,
        timescale=("1ns", "1ps"),
    )
    total, failed = get_results(results)
    print(f"{args.module} ({flavor}): {total - failed} of {total} passed")
    return 1 if failed or total == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
