#!/usr/bin/env python3
"""L2 write-through unit tests."""

import sys
from pathlib import Path

sys.path.append(str(Path(__file__).resolve().parents[1]))
from runner import Unit, main  # noqa: E402

UNIT = Unit(
    name="l2_wt",
    top="tb_l2_wt",
    sources=[
        "rtl/rl_pkg.sv",
        "rtl/common/*.sv",
        "rtl/l2/rl_l2_wt.sv",
        "dv/unit/l2_wt/tb_l2_wt.sv",
    ],
    tests=["test_l2_wt"],
    build_args=["-Wno-fatal", "-O2"],
    seed=1,
)

if __name__ == "__main__":
    sys.exit(main(UNIT))
