#!/usr/bin/env python3
"""APB register block unit tests."""

import sys
from pathlib import Path

sys.path.append(str(Path(__file__).resolve().parents[1]))
from runner import ROOT, Unit, main  # noqa: E402

UNIT = Unit(
    name="csr",
    top="tb_csr",
    sources=[
        "rtl/rl_pkg.sv",
        "rtl/csr/rl_csr_counter.sv",
        "rtl/csr/rl_csr.sv",
        "dv/unit/csr/tb_csr.sv",
    ],
    tests=["test_csr"],
    build_args=["-Wall", "-Wno-fatal", str(ROOT / "lint" / "verilator.vlt"), "-O2"],
    timescale=("1ns", "1ps"),
    seed=1,
)

if __name__ == "__main__":
    sys.exit(main(UNIT))
