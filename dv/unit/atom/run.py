#!/usr/bin/env python3
"""L2 atomic ALU unit tests."""

import sys
from pathlib import Path

sys.path.append(str(Path(__file__).resolve().parents[1]))
from runner import Unit, main  # noqa: E402

UNIT = Unit(
    name="atom",
    top="rl_l2_atom",
    sources=[
        "rtl/rl_pkg.sv",
        "rtl/l2/rl_l2_atom_int.sv",
        "rtl/l2/rl_l2_atom_fadd.sv",
        "rtl/l2/rl_l2_atom.sv",
    ],
    tests=["test_atom"],
    build_args=["-O2"],
    seed=1,
)

if __name__ == "__main__":
    sys.exit(main(UNIT))
