#!/usr/bin/env python3
"""Build the common blocks with Verilator and run their cocotb unit tests."""

import argparse
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/unit/common", help="build folder")
    parser.add_argument("--test", default=None, help="run only this test")
    args = parser.parse_args()
    build = Path(args.build).resolve()

    runner = get_runner("verilator")
    runner.build(
        sources=[ROOT / "rtl" / "common" / "rl_arb_rr_age.sv"],
        hdl_toplevel="rl_arb_rr_age",
        build_dir=build,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"],
        parameters={"N": 4, "AGE_LIMIT": 16},
        always=True,
    )
    results = runner.test(
        hdl_toplevel="rl_arb_rr_age",
        test_module="test_arb",
        test_dir=HERE,
        build_dir=build,
        testcase=args.test,
        plusargs=["+verilator+rand+reset+2"],
        results_xml=str(build / "results.xml"),
    )
    failed = sum(1 for case in ElementTree.parse(results).getroot().iter("testcase")
                 if case.find("failure") is not None or case.find("error") is not None)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
