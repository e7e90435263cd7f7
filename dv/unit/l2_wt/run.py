"""Build and run the L2 write-through unit testbench on Verilator."""

import argparse
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/unit/l2_wt", help="build folder")
    parser.add_argument("--test", default=None, help="run one test by name")
    parser.add_argument("--seed", default=1, type=int)
    args = parser.parse_args()

    sources = [ROOT / "rtl/rl_pkg.sv"]
    sources += sorted((ROOT / "rtl/common").glob("*.sv"))
    sources += [ROOT / "rtl/l2/rl_l2_wt.sv", HERE / "tb_l2_wt.sv"]
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel="tb_l2_wt",
        build_dir=args.build,
        build_args=["--assert", "-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique",
                    "-O2", "-j", "4"],
        always=False,
    )
    results = runner.test(
        hdl_toplevel="tb_l2_wt",
        test_module="test_l2_wt",
        test_dir=args.build,
        build_dir=args.build,
        testcase=args.test,
        seed=args.seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{args.seed + 1}"],
        extra_env={"PYTHONDONTWRITEBYTECODE": "1"},
    )
    tests, failed = get_results(results)
    print(f"l2_wt unit tests: {tests - failed} of {tests} passed")
    return 1 if failed or tests == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
