#!/usr/bin/env python3
"""Build the L2 atomic ALU with Verilator and run its cocotb unit tests."""

import argparse
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
SOURCES = [
    "rtl/rl_pkg.sv",
    "rtl/l2/rl_l2_atom_int.sv",
    "rtl/l2/rl_l2_atom_fadd.sv",
    "rtl/l2/rl_l2_atom.sv",
]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/unit/atom", help="build folder")
    parser.add_argument("--test", default=None, help="run one test by name")
    parser.add_argument("--seed", default=1, type=int)
    args = parser.parse_args()
    build = Path(args.build).resolve()

    runner = get_runner("verilator")
    runner.build(
        sources=[ROOT / name for name in SOURCES],
        hdl_toplevel="rl_l2_atom",
        build_dir=build,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique", "-O2"],
        always=True,
    )
    results = runner.test(
        hdl_toplevel="rl_l2_atom",
        test_module="test_atom",
        test_dir=HERE,
        build_dir=build,
        testcase=args.test,
        seed=args.seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{args.seed + 1}"],
        extra_env={"PYTHONDONTWRITEBYTECODE": "1"},
        results_xml=str(build / "results.xml"),
    )
    tests, failed = get_results(results)
    print(f"atom unit tests: {tests - failed} of {tests} passed")
    return 1 if failed or tests == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
