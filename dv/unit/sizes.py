"""Counts of the rl_pkg size set a testbench was built with.

The runner passes the set's define (RL_LAYOUT, RL_FORMAL) in RL_SIZE, and the
counts are read from the package source, so a test never repeats them.
"""

import os
import re
from pathlib import Path

PACKAGE = Path(__file__).resolve().parents[2] / "rtl" / "rl_pkg.sv"
DIRECTIVE = re.compile(r"^`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)")
COUNT = re.compile(r"^\s*localparam int unsigned (\w+) = (\d+);")


def package_sizes(size=None):
    """Counts of the size set named by `size` (or RL_SIZE), the product's without one. A define
    tested inside a size set (RL_FORMAL_FAIR) is taken as not set."""
    size = os.environ.get("RL_SIZE", "") if size is None else size
    branches = {}
    current = None
    # Per nested block: whether its present branch is taken, and whether one was
    nested = []
    for line in PACKAGE.read_text().splitlines():
        directive = DIRECTIVE.match(line)
        if directive:
            kind, name = directive.groups()
            if nested or (current is not None and kind in ("ifdef", "ifndef")):
                if kind in ("ifdef", "ifndef"):
                    nested.append([kind == "ifndef", kind == "ifndef"])
                elif kind == "elsif":
                    nested[-1][0] = False
                elif kind == "else":
                    nested[-1][0] = not nested[-1][1]
                else:
                    nested.pop()
            elif kind in ("ifdef", "elsif"):
                current = name
                branches[current] = {}
            elif kind == "else":
                current = ""
                branches[current] = {}
            elif kind == "endif":
                current = None
        elif current is not None and all(taken for taken, _ in nested):
            count = COUNT.match(line)
            if count:
                branches[current][count.group(1)] = int(count.group(2))
    if size not in branches:
        raise KeyError(f"rl_pkg has no size set {size!r}")
    if not branches[size]:
        raise ValueError(f"rl_pkg size set {size!r} has no counts")
    return branches[size]
