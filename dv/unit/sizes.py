"""Counts of the rl_pkg size set a testbench was built with.

The runner passes the set's define (RL_LAYOUT, RL_FORMAL) in RL_SIZE, and the
counts are read from the package source, so a test never repeats them.
"""

import os
import re
from pathlib import Path

PACKAGE = Path(__file__).resolve().parents[2] / "rtl" / "rl_pkg.sv"
BRANCH = re.compile(r"^`(ifdef|elsif) (\w+)\s*$")
COUNT = re.compile(r"^\s*localparam int unsigned (\w+) = (\d+);")


def package_sizes(size=None):
    """Counts of the size set named by `size` (or RL_SIZE), the product's without one."""
    size = os.environ.get("RL_SIZE", "") if size is None else size
    branches = {}
    current = None
    for line in PACKAGE.read_text().splitlines():
        branch = BRANCH.match(line)
        if branch:
            current = branch.group(2)
            branches[current] = {}
        elif line.startswith("`else"):
            current = ""
            branches[current] = {}
        elif line.startswith("`endif"):
            current = None
        elif current is not None:
            count = COUNT.match(line)
            if count:
                branches[current][count.group(1)] = int(count.group(2))
    if size not in branches:
        raise KeyError(f"rl_pkg has no size set {size!r}")
    if not branches[size]:
        raise ValueError(f"rl_pkg size set {size!r} has no counts")
    return branches[size]
