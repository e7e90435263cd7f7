#!/usr/bin/env python3
"""Build the crossbar with Verilator and run its cocotb unit tests."""

import argparse
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
SOURCES = [
    "rtl/rl_pkg.sv",
    "rtl/common/rl_fifo.sv",
    "rtl/common/rl_arb_rr_age.sv",
    "rtl/xbar/rl_xbar_req_bank.sv",
    "rtl/xbar/rl_xbar_rsp_port.sv",
    "rtl/xbar/rl_xbar.sv",
]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/unit/xbar", help="build folder")
    parser.add_argument("--test", default=None, help="run only this test")
    args = parser.parse_args()
    build = Path(args.build).resolve()

    runner = get_runner("verilator")
    runner.build(
        sources=[ROOT / name for name in SOURCES],
        hdl_toplevel="rl_xbar",
        build_dir=build,
        build_args=[
            "--assert",
            "--x-assign",
            "unique",
            "--x-initial",
            "unique",
            "-O2",
        ],
        always=True,
    )
    results = runner.test(
        hdl_toplevel="rl_xbar",
        test_module="test_xbar",
        test_dir=HERE,
        build_dir=build,
        testcase=args.test,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"],
        results_xml=str(build / "results.xml"),
    )

    failed = 0
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        if case.find("failure") is not None or case.find("error") is not None:
            failed += 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
