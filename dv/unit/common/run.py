#!/usr/bin/env python3
"""Age-aware round-robin arbiter unit tests."""

import sys
from pathlib import Path

sys.path.append(str(Path(__file__).resolve().parents[1]))
from runner import Unit, main  # noqa: E402

UNIT = Unit(
    name="common",
    top="rl_arb_rr_age",
    sources=["rtl/common/rl_arb_rr_age.sv"],
    tests=["test_arb"],
    parameters={"N": 4, "AGE_LIMIT": 16},
)

if __name__ == "__main__":
    sys.exit(main(UNIT))
