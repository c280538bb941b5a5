#!/usr/bin/env python3
"""Build and run the atl_link unit tests under Verilator, in both builds."""
import argparse
import os
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]

SOURCES = [
    ROOT / "rtl/pkg/atl_pkg.sv",
    *sorted((ROOT / "rtl/if").glob("*.sv")),
    *sorted((ROOT / "rtl/common").glob("*.sv")),
    *sorted((ROOT / "rtl/link").glob("*.sv")),
    ROOT / "rtl/checkers/atl_link_chk.sv",
    HERE / "tb_atl_link.sv",
]

# Line, branch and cover-point data for make coverage
COVERAGE_ARGS = (["--coverage-line", "--coverage-user", "--output-split-cfuncs", "1000"]
                 if os.environ.get("ATL_COVERAGE") else [])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-dir", default=str(ROOT / "build" / "unit_link"))
    args = parser.parse_args()
    failed = 0
    for has_completer in (1, 0):
        build_dir = Path(args.build_dir) / f"completer{has_completer}"
        runner = get_runner("verilator")
        runner.build(
            sources=SOURCES,
            hdl_toplevel="tb_atl_link",
            parameters={"HAS_COMPLETER": has_completer},
            build_args=["--assert", *COVERAGE_ARGS],
            build_dir=build_dir,
            timescale=("1ns", "1ps"),
            always=True,
        )
        results = runner.test(
            hdl_toplevel="tb_atl_link",
            test_module="test_atl_link",
            test_dir=HERE,
            build_dir=build_dir,
            extra_env={"HAS_COMPLETER": str(has_completer)},
            seed=7,
            results_xml=str(build_dir / "results.xml"),
        )
        total, fails = get_results(results)
        print(f"atl_link HAS_COMPLETER={has_completer}: {total - fails}/{total} passed")
        failed += fails
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
