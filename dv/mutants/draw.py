#!/usr/bin/env python3
"""Draw RTL lines for planted faults and append them to the mutant table.

Lines are drawn with shuf from a fixed random source, so a draw can be
repeated. Each drawn line gets the first operator of the fixed list that
applies to it. Rows already in the table are kept; a new draw only adds rows.
"""

import argparse
import csv
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]

# Fixed operator list, tried in this order
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("not-dropped", r"!(?=[A-Za-z_(])", ""),
    ("inc-to-dec", r"\+ 1'b1", "- 1'b1"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("bitand-to-bitor", r"(?<![&])&(?![&])", "|"),
    ("bitor-to-bitand", r"(?<![|])\|(?![|])", "&"),
    ("invert-dropped", r"~(?=[A-Za-z_(])", ""),
    ("fill-zero-to-one", r"'0\b", "'1"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case)\b|valid|ready|grant|stall|hit|free|full|empty|push|pop|"
    r"state|busy|pend|stale|credit|room|lock|sel|_we\b|_ce\b|_re\b|wake|retire"
)


UNIT_PREFIXES = [
    ("rl_l2_atom", "atom"),
    ("rl_l2_mshr", "l2_mshr"),
    ("rl_l2_wb", "l2_mshr"),
    ("rl_mem_mux", "l2_mshr"),
    ("rl_l2_", "l2"),
    ("rl_l1", "l1"),
    ("rl_xbar", "xbar"),
]


def unit_of(path: Path) -> str:
    for prefix, unit in UNIT_PREFIXES:
        if path.name.startswith(prefix):
            return unit
    return path.parent.name


def candidate_lines(files):
    out = []
    for path in files:
        # Assertions are not product logic, and the synthesis-only macro
        # tiling never runs in simulation, so neither is drawn from.
        skip = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            stripped = text.strip()
            if stripped.startswith(("`ifndef SYNTHESIS", "`ifdef SYNTHESIS")):
                skip = True
            if skip:
                if stripped.startswith(("`endif", "`else")):
                    skip = False
                continue
            if not stripped or stripped.startswith("//"):
                continue
            if re.match(r"^(logic|input|output|localparam|parameter|typedef|import|module|function|return)\b", stripped):
                continue
            if not ("=" in stripped or stripped.startswith(("if", "else if", "end else if"))):
                continue
            for name, pattern, _ in OPERATORS:
                if re.search(pattern, text.split("//")[0]):
                    out.append((path, number, text))
                    break
    return out


def shuffled(items, seed: str):
    listing = "\n".join(str(index) for index in range(len(items))) + "\n"
    source = subprocess.run(
        ["bash", "-c", f"shuf --random-source=<(yes {seed})"],
        input=listing, capture_output=True, text=True, check=True)
    return [items[int(token)] for token in source.stdout.split()]


def main() -> int:
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="rillet")
    parser.add_argument("--control", type=int, default=None,
                        help="rows drawn from control lines (half of --count, rounded up, by default)")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    rows = []
    if TABLE.exists():
        with TABLE.open() as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(row["file"], row["line"]) for row in rows}

    files = [ROOT / name for name in args.files]
    pool = [item for item in candidate_lines(files)
            if (str(item[0].relative_to(ROOT)), str(item[1])) not in taken]
    control = [item for item in pool if CONTROL_WORDS.search(item[2])]
    data = [item for item in pool if not CONTROL_WORDS.search(item[2])]
    want_control = (args.count + 1) // 2 if args.control is None else min(args.control, args.count)
    picks = shuffled(control, args.seed)[:want_control]
    picks += shuffled(data, args.seed)[:args.count - len(picks)]

    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    for path, number, text in picks:
        code = text.split("//")[0]
        for name, pattern, replacement in OPERATORS:
            match = re.search(pattern, code)
            if match:
                new = code[:match.start()] + replacement + code[match.end():]
                break
        rows.append({
            "id": str(next_id),
            "unit": unit_of(path),
            "file": str(path.relative_to(ROOT)),
            "line": str(number),
            "class": "control" if CONTROL_WORDS.search(text) else "data",
            "operator": name,
            "old": code.strip(),
            "new": new.strip(),
            "test": "",
        })
        next_id += 1

    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(picks)} rows added, {len(rows)} in the table")
    return 0


if __name__ == "__main__":
    sys.exit(main())
