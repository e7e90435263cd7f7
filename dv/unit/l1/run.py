#!/usr/bin/env python3
"""Build the L1 tile with Verilator and run its cocotb unit tests."""

import argparse
import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/unit/l1", help="build folder")
    parser.add_argument("--test", default=None, help="run only this test")
    args = parser.parse_args()
    os.environ["SIM_BUILD"] = str(Path(args.build).resolve())
    if args.test:
        os.environ["L1_TESTCASE"] = args.test

    import test_l1
    try:
        test_l1.test_l1_runner()
    except AssertionError as failure:
        print(f"l1 unit tests: {failure}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
