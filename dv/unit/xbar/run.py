#!/usr/bin/env python3
"""Crossbar unit tests."""

import sys
from pathlib import Path

sys.path.append(str(Path(__file__).resolve().parents[1]))
from runner import Unit, main  # noqa: E402

UNIT = Unit(
    name="xbar",
    top="rl_xbar",
    sources=[
        "rtl/rl_pkg.sv",
        "rtl/common/rl_fifo.sv",
        "rtl/common/rl_arb_rr_age.sv",
        "rtl/xbar/rl_xbar_req_bank.sv",
        "rtl/xbar/rl_xbar_rsp_port.sv",
        "rtl/xbar/rl_xbar.sv",
    ],
    tests=["test_xbar"],
    build_args=["-O2"],
    sim_seed=7,
)

if __name__ == "__main__":
    sys.exit(main(UNIT))
