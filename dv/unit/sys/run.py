#!/usr/bin/env python3
"""System-scope unit tests."""

import sys
from pathlib import Path

sys.path.append(str(Path(__file__).resolve().parents[1]))
from runner import Unit, main  # noqa: E402

UNIT = Unit(
    name="sys",
    top="tb_sys",
    sources=[
        "rtl/rl_pkg.sv",
        "rtl/common/*.sv",
        "rtl/l2/rl_mem_mux.sv",
        "rtl/sys/rl_sys_gen.sv",
        "rtl/sys/rl_sys.sv",
        "dv/unit/sys/tb_sys.sv",
    ],
    tests=["test_sys"],
    build_args=["-Wno-fatal", "-O2"],
    timescale=("1ns", "1ps"),
    seed=1,
)

if __name__ == "__main__":
    sys.exit(main(UNIT))
