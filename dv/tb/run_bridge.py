#!/usr/bin/env python3
"""Build either top in Verilator and run cocotb test modules on it."""

import argparse
import os
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

from run_top import in_build, read_file_list

REPO = Path(__file__).resolve().parents[2]
TB = Path(__file__).resolve().parent

BUILDS = {
    "atl_requester_top": ("atl_requester.f", ["atl_checkers.f"]),
    "atl_bridge_top": ("atl_bridge.f", ["atl_checkers.f", "atl_checkers_bridge.f"]),
}

# Wide enough for the largest RAM model array, so toggle coverage counts every storage bit
TOGGLE_MAX_WIDTH = 1 << 20


def gather_sources(top, with_checkers):
    file_list, checker_lists = BUILDS[top]
    sources, includes, defines = read_file_list(REPO / "rtl" / file_list)
    if with_checkers:
        # A checker binds to its unit, so only checkers of units in this build are
        # taken. Files shared by the checkers are always taken.
        units = {source.stem for source in sources}
        for name in checker_lists:
            more = read_file_list(REPO / "rtl" / name)
            sources += [source for source in more[0]
                        if source not in sources and in_build(source, units)]
            includes += more[1]
            defines += more[2]
    return sources, includes, defines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", default="atl_bridge_top", choices=sorted(BUILDS))
    parser.add_argument("--build", default=str(REPO / "build" / "tb3"))
    parser.add_argument("--module", default="test_bridge")
    parser.add_argument("--testcase", default=None, nargs="*")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random-init", action="store_true")
    parser.add_argument("--no-checkers", action="store_true")
    parser.add_argument("--toggle", action="store_true", help="build with toggle coverage")
    parser.add_argument("--coverage-file", default=None)
    parser.add_argument("--toggle-control", default=None,
                        help="Verilator control file that limits toggle coverage")
    parser.add_argument("--env", nargs="*", default=[], help="NAME=VALUE pairs for the test")
    parser.add_argument("--no-build", action="store_true", help="run the simulator already built")
    parser.add_argument("--extra-source", nargs="*", default=[], help="sources missing from the file list")
    parser.add_argument("--run-dir", default=None,
                        help="folder of the run and its results, so runs of one build can go side by side")
    args = parser.parse_args()

    sources, includes, defines = gather_sources(args.top, not args.no_checkers)
    sources[-1:-1] = [Path(name).resolve() for name in args.extra_source]

    build_args = ["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-O2"]
    plusargs = []
    test_args = []
    flavor = args.top.removeprefix("atl_").removesuffix("_top")
    if args.random_init:
        build_args += ["--x-assign", "unique", "--x-initial", "unique"]
        plusargs += ["+verilator+rand+reset+2", f"+verilator+seed+{args.seed}"]
        flavor += "_random_init"
    if args.toggle:
        build_args += ["--coverage-toggle", "--coverage-max-width", str(TOGGLE_MAX_WIDTH)]
        test_args += ["--coverage-per-instance"]
        flavor += "_toggle"
        # The toggle build is several times larger, and unoptimized C++ builds it in a fraction of the time
        os.environ["MAKEFLAGS"] = "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
        if args.toggle_control:
            build_args += [str(Path(args.toggle_control).resolve())]
            flavor += "_" + Path(args.toggle_control).stem
            # A build limited to a few units is small enough to optimize the
            # eval code, which long runs spend most of their time in
            os.environ["MAKEFLAGS"] = "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
        if args.coverage_file:
            plusargs += [f"+verilator+coverage+file+{Path(args.coverage_file).resolve()}"]

    build_dir = Path(args.build) / flavor
    python_path = [str(TB), str(REPO / "dv" / "model")]
    sys.path[:0] = python_path
    os.environ["PYTHONPATH"] = os.pathsep.join(python_path + [os.environ.get("PYTHONPATH", "")])
    extra_env = {"ATL_SEED": str(args.seed), "ATL_TOP": args.top}
    for item in args.env:
        name, _, value = item.partition("=")
        extra_env[name] = value

    runner = get_runner("verilator")
    if args.no_build:
        runner.build_dir = build_dir
        runner.hdl_toplevel = args.top
        runner._vhdl_sources = []
        runner._verilog_sources = []
        runner._sources = []
        runner._includes = []
        runner._defines = {}
        runner._parameters = {}
        runner._build_args = []
    else:
        runner.build(
            sources=sources,
            includes=includes,
            defines={item.split("=")[0]: (item.split("=")[1] if "=" in item else 1) for item in defines},
            hdl_toplevel=args.top,
            build_args=build_args,
            build_dir=build_dir,
            timescale=("1ns", "1ps"),
        )
    results_name = f"results_{args.module}_{flavor}"
    if args.testcase:
        results_name += "_" + "_".join(args.testcase)
    results = runner.test(
        test_module=args.module,
        hdl_toplevel=args.top,
        hdl_toplevel_lang="verilog",
        testcase=args.testcase,
        plusargs=plusargs,
        test_args=test_args,
        build_dir=build_dir,
        test_dir=Path(args.run_dir).resolve() if args.run_dir else build_dir,
        results_xml=f"{results_name}.xml",
        extra_env=extra_env,
        seed=args.seed,
        timescale=("1ns", "1ps"),
    )
    total, failed = get_results(results)
    print(f"{args.module} ({flavor}): {total - failed} of {total} passed")
    return 1 if failed or total == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
