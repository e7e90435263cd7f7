"""Counts of the rl_pkg size set a testbench was built with.

The runner passes the set's define (RL_LAYOUT, RL_FORMAL) in RL_SIZE, and the
counts are read from the package source, so a test never repeats them.
"""

import os
import re
from pathlib import Path

PACKAGE = Path(__file__).resolve().parents[2] / "rtl" / "rl_pkg.sv"
BRANCH = re.compile(r"^`(ifdef|ifndef|elsif) (\w+)\s*$")
COUNT = re.compile(r"^\s*localparam int unsigned (\w+) = (\d+);")


def package_sizes(size=None):
    """Counts of the size set named by `size` (or RL_SIZE), the product's without one.

    The package is read as the preprocessor would with only that define set,
    so a size set may hold nested branches of its own (RL_FORMAL_FAIR).
    """
    size = os.environ.get("RL_SIZE", "") if size is None else size
    defined = {size} if size else set()
    names = set()
    counts = {}
    # Per open branch: whether its parent is active and whether an arm was taken
    stack = []
    active = True
    for line in PACKAGE.read_text().splitlines():
        branch = BRANCH.match(line.strip())
        if branch:
            kind, name = branch.groups()
            names.add(name)
            hit = (name in defined) != (kind == "ifndef")
            if kind == "elsif":
                parent, taken = stack[-1]
                hit = hit and not taken
                stack[-1] = (parent, taken or hit)
            else:
                parent = active
                stack.append((parent, hit))
            active = parent and hit
        elif line.strip().startswith("`else"):
            parent, taken = stack[-1]
            stack[-1] = (parent, True)
            active = parent and not taken
        elif line.strip().startswith("`endif"):
            active = stack.pop()[0]
        elif active:
            count = COUNT.match(line)
            if count:
                counts[count.group(1)] = int(count.group(2))
    if size and size not in names:
        raise KeyError(f"rl_pkg has no size set {size!r}")
    if "L2_REPLAY" not in counts:
        raise ValueError(f"rl_pkg size set {size!r} has no counts")
    return counts
