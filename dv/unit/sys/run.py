#!/usr/bin/env python3
"""Build the system-scope unit with Verilator and run its cocotb unit tests."""

import argparse
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/unit/sys", help="build folder")
    parser.add_argument("--test", default=None, help="run one test by name")
    parser.add_argument("--seed", default=1, type=int)
    args = parser.parse_args()
    build = Path(args.build).resolve()

    sources = [ROOT / "rtl/rl_pkg.sv", ROOT / "rtl/common/rl_fifo.sv", ROOT / "rtl/common/rl_arb_rr_age.sv",
               ROOT / "rtl/sys/rl_sys_gen.sv", ROOT / "rtl/sys/rl_sys_host.sv", ROOT / "rtl/sys/rl_sys.sv",
               HERE / "tb_sys.sv"]
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel="tb_sys",
        build_dir=build,
        build_args=["--assert", "-Wall", "-Wno-fatal", str(ROOT / "lint/verilator.vlt"),
                    "--x-assign", "unique", "--x-initial", "unique", "-O2"],
        timescale=("1ns", "1ps"),
        always=False,
    )
    results = runner.test(
        hdl_toplevel="tb_sys",
        test_module="test_sys",
        test_dir=HERE,
        build_dir=build,
        testcase=args.test,
        seed=args.seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{args.seed + 1}"],
        extra_env={"PYTHONDONTWRITEBYTECODE": "1"},
        results_xml=str(build / "results.xml"),
    )
    tests, failed = get_results(results)
    print(f"sys unit tests: {tests - failed} of {tests} passed")
    return 1 if failed or tests == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
