#!/usr/bin/env python3
"""Build one L2 bank with Verilator and run its cocotb unit tests."""

import argparse
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
SOURCES = [
    "rtl/rl_pkg.sv",
    "rtl/l2/rl_l2_pipe_pkg.sv",
    "rtl/l2/rl_l2_atom_int.sv",
    "rtl/l2/rl_l2_atom_fadd.sv",
    "rtl/l2/rl_l2_atom.sv",
    "rtl/common/rl_fifo.sv",
    "rtl/common/rl_axi_check.sv",
    "rtl/common/rl_arb_rr_age.sv",
    "rtl/common/rl_ram_sp.sv",
    "rtl/common/rl_ram_1r1w.sv",
    "rtl/l2/rl_l2_wb.sv",
    "rtl/l2/rl_l2_mshr.sv",
    "rtl/l2/rl_l2_wt.sv",
    "rtl/l2/rl_l2_pipe_input.sv",
    "rtl/l2/rl_l2_pipe_replay.sv",
    "rtl/l2/rl_l2_pipe_data.sv",
    "rtl/l2/rl_l2_pipe_front.sv",
    "rtl/l2/rl_l2_pipe_decide.sv",
    "rtl/l2/rl_l2_pipe.sv",
    "rtl/l2/rl_l2_bank.sv",
    "rtl/l2/rl_mem_mux.sv",
    "dv/unit/l2/tb_l2_delay.sv",
    "dv/unit/l2/tb_l2_bank.sv",
]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/unit/l2", help="build folder")
    parser.add_argument("--test", default=None, help="run only this test")
    parser.add_argument("--seed", default=1, type=int, help="Python random seed")
    args = parser.parse_args()
    build = Path(args.build).resolve()

    runner = get_runner("verilator")
    runner.build(
        sources=[ROOT / name for name in SOURCES],
        hdl_toplevel="tb_l2_bank",
        build_dir=build,
        build_args=[
            "--assert",
            "-Wno-fatal",
            "--x-assign",
            "unique",
            "--x-initial",
            "unique",
            "-O2",
        ],
        always=True,
    )
    # The test module is imported from here; keep its byte code out of the tree
    results = runner.test(
        hdl_toplevel="tb_l2_bank",
        test_module="test_l2_bank",
        test_dir=HERE,
        build_dir=build,
        testcase=args.test,
        seed=args.seed,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"],
        extra_env={"PYTHONDONTWRITEBYTECODE": "1"},
        results_xml=str(build / "results.xml"),
    )

    failed = 0
    cases = 0
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        cases += 1
        if case.find("failure") is not None or case.find("error") is not None:
            failed += 1
    return 1 if failed or not cases else 0


if __name__ == "__main__":
    sys.exit(main())
