#!/usr/bin/env python3
"""Builds the table and matcher testbench and runs its cocotb tests."""

import argparse
import os
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[3]
SOURCES = [
    "rtl/pkg/atl_pkg.sv",
    *sorted(str(p.relative_to(ROOT)) for p in (ROOT / "rtl/if").glob("*.sv")),
    "rtl/common/atl_clock_gate.sv",
    "rtl/common/atl_ram_1r1w.sv",
    "rtl/common/atl_read_stage.sv",
    "rtl/common/atl_fifo_ram.sv",
    "rtl/ort/atl_ort_state.sv",
    "rtl/ort/atl_ort_free.sv",
    "rtl/ort/atl_ort_log.sv",
    "rtl/ort/atl_ort.sv",
    "rtl/rsp_match/atl_rsp_match.sv",
    "rtl/checkers/atl_reset_seen.sv",
    "rtl/checkers/atl_ort_chk.sv",
    "rtl/checkers/atl_ort_formal_chk.sv",
    "rtl/checkers/atl_rsp_match_chk.sv",
    "dv/unit/ort/atl_ort_tb.sv",
]

# Line, branch and cover-point data for make coverage
COVERAGE_ARGS = (["--coverage-line", "--coverage-user", "--output-split-cfuncs", "1000"]
                 if os.environ.get("ATL_COVERAGE") else [])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-dir", default="build/unit_ort")
    parser.add_argument("--sim", default="verilator")
    parser.add_argument("--num-tags", type=int, default=64)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--testcase", action="append", default=None, help="run only this test")
    args = parser.parse_args()

    build_dir = Path(args.build_dir).resolve() / f"tags{args.num_tags}"
    runner = get_runner(args.sim)
    build_args = []
    if args.sim == "verilator":
        build_args = ["--assert", "-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique",
                      *COVERAGE_ARGS]
    runner.build(
        sources=[ROOT / s for s in SOURCES],
        hdl_toplevel="atl_ort_tb",
        parameters={"NUM_TAGS": args.num_tags},
        build_args=build_args,
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
    )
    test_args = ["+verilator+rand+reset+2"] if args.sim == "verilator" else []
    results = runner.test(
        test_module="test_ort",
        hdl_toplevel="atl_ort_tb",
        test_dir=Path(__file__).resolve().parent,
        build_dir=build_dir,
        seed=args.seed,
        testcase=args.testcase,
        plusargs=test_args,
        results_xml=str(build_dir / "results.xml"),
    )
    tests, failures = get_results(results)
    print(f"atl_ort unit tests at {args.num_tags} tags: {tests - failures} of {tests} passed")
    return 1 if failures or tests == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
