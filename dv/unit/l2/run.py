#!/usr/bin/env python3
"""L2 bank unit tests."""

import sys
from pathlib import Path

sys.path.append(str(Path(__file__).resolve().parents[1]))
from runner import Unit, main  # noqa: E402

UNIT = Unit(
    name="l2",
    top="tb_l2_bank",
    sources=[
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
        "rtl/l2/rl_l2_mshr_pkg.sv",
        "rtl/l2/rl_l2_wb.sv",
        "rtl/l2/rl_l2_mshr_table.sv",
        "rtl/l2/rl_l2_mshr_read.sv",
        "rtl/l2/rl_l2_mshr_fill.sv",
        "rtl/l2/rl_l2_mshr.sv",
        "rtl/l2/rl_l2_wt.sv",
        "rtl/l2/rl_l2_pipe_input.sv",
        "rtl/l2/rl_l2_pipe_replay.sv",
        "rtl/l2/rl_l2_pipe_data.sv",
        "rtl/l2/rl_l2_pipe_front.sv",
        "rtl/l2/rl_l2_pipe_decide.sv",
        "rtl/l2/rl_l2_pipe_stage.sv",
        "rtl/l2/rl_l2_pipe.sv",
        "rtl/l2/rl_l2_bank.sv",
        "rtl/l2/rl_mem_mux.sv",
        "dv/unit/l2/tb_l2_delay.sv",
        "dv/unit/l2/tb_l2_bank.sv",
    ],
    tests=["test_l2_bank"],
    build_args=["-Wno-fatal", "-O2"],
    seed=1,
    sim_seed=7,
)

if __name__ == "__main__":
    sys.exit(main(UNIT))
