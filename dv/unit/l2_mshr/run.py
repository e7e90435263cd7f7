#!/usr/bin/env python3
"""L2 MSHR file, write-back buffer and DRAM port multiplexer unit tests."""

import sys
from pathlib import Path

sys.path.append(str(Path(__file__).resolve().parents[1]))
from runner import VERILATOR_JOBS, Unit, main  # noqa: E402

UNIT = Unit(
    name="l2_mshr",
    top="tb_l2_mshr",
    sources=[
        "rtl/rl_pkg.sv",
        "rtl/common/*.sv",
        "rtl/l2/rl_l2_mshr_pkg.sv",
        "rtl/l2/rl_l2_wb.sv",
        "rtl/l2/rl_l2_mshr_table.sv",
        "rtl/l2/rl_l2_mshr_read.sv",
        "rtl/l2/rl_l2_mshr_fill.sv",
        "rtl/l2/rl_l2_mshr.sv",
        "rtl/l2/rl_mem_mux.sv",
        "dv/unit/l2_mshr/tb_l2_mshr.sv",
    ],
    tests=["test_l2_mshr"],
    build_args=["-Wno-fatal", "-O2", *VERILATOR_JOBS],
    seed=1,
)

if __name__ == "__main__":
    sys.exit(main(UNIT))
