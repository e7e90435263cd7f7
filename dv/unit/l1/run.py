#!/usr/bin/env python3
"""L1 tile and scope engine unit tests."""

import sys
from pathlib import Path

sys.path.append(str(Path(__file__).resolve().parents[1]))
from runner import VERILATOR_JOBS, Unit, main  # noqa: E402

UNIT = Unit(
    name="l1",
    top="tb_l1",
    sources=["rtl/rl_pkg.sv", "rtl/common/*.sv", "rtl/l1/*.sv", "dv/unit/l1/tb_l1.sv"],
    tests=["test_l1", "test_scope"],
    build_args=["-Wno-fatal", "-Wno-UNUSEDPARAM", *VERILATOR_JOBS],
    timescale=("1ns", "1ps"),
)

if __name__ == "__main__":
    sys.exit(main(UNIT))
