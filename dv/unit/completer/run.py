#!/usr/bin/env python3
"""Build and run the atl_completer unit tests under Verilator."""
import argparse
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]

SOURCES = [
    ROOT / "rtl/pkg/atl_pkg.sv",
    *sorted((ROOT / "rtl/if").glob("*.sv")),
    *sorted((ROOT / "rtl/common").glob("*.sv")),
    *sorted((ROOT / "rtl/completer").glob("*.sv")),
    ROOT / "rtl/checkers/atl_completer_chk.sv",
    HERE / "tb_atl_completer.sv",
]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-dir", default=str(ROOT / "build" / "unit_completer"))
    args = parser.parse_args()
    build_dir = Path(args.build_dir)
    runner = get_runner("verilator")
    runner.build(
        sources=SOURCES,
        hdl_toplevel="tb_atl_completer",
        build_args=["--assert"],
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        always=True,
    )
    results = runner.test(
        hdl_toplevel="tb_atl_completer",
        test_module="test_atl_completer",
        test_dir=HERE,
        build_dir=build_dir,
        seed=11,
        results_xml=str(build_dir / "results.xml"),
    )
    total, failed = get_results(results)
    print(f"atl_completer: {total - failed}/{total} passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
