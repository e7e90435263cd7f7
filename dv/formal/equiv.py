#!/usr/bin/env python3
"""Prove a unit of the working tree equivalent to the same unit at an earlier revision."""

import argparse
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
RAMS = ["rl_ram_sp", "rl_ram_1r1w"]


def export(rev: str, folder: Path):
    listing = subprocess.run(["git", "-C", str(ROOT), "show", f"{rev}:rtl/rl.f"],
                             capture_output=True, text=True, check=True).stdout
    for path in ["syn/asap7_macros.sv", "rtl/rl.f"] + listing.split():
        text = subprocess.run(["git", "-C", str(ROOT), "show", f"{rev}:{path}"],
                              capture_output=True, text=True, check=True).stdout
        (folder / path).parent.mkdir(parents=True, exist_ok=True)
        (folder / path).write_text(text)


def read(tree: Path, top: str, defines, work: Path, side: str):
    files = [tree / "syn" / "asap7_macros.sv"]
    files += [tree / path for path in (tree / "rtl" / "rl.f").read_text().split()]
    options = " ".join(f"-D{name}" for name in ["SYNTHESIS"] + defines)
    options += "".join(f" --blackboxed-module {ram}" for ram in RAMS)
    script = work / f"{side}.ys"
    script.write_text(
        f"read_slang {options} --top {top} {' '.join(str(f) for f in files)}\n"
        f"prep -top {top}\nflatten\nmemory_map\nopt_clean\n"
        f"write_rtlil {work / side}.il\n"
        f"tee -q -o {work / side}.names select -list {top}/w:* {top}/c:*\n")
    subprocess.run(["yosys", "-q", "-l", f"{work / side}.log", str(script)], capture_output=True, check=True)

    names = set()
    for line in (work / f"{side}.names").read_text().splitlines():
        name = line.partition("/")[2]
        if name and not name.startswith("$"):
            names.add(name)
    return names


def renames(gold, gate):
    # Logic that moved into a new instance keeps its name one level down, so a
    # gate object takes the gold name it has without one u_ level
    pairs = []
    taken = set(gate)
    for name in sorted(gate - gold):
        parts = name.split(".")
        for level, part in enumerate(parts[:-1]):
            if not part.startswith("u_"):
                continue
            old = ".".join(parts[:level] + parts[level + 1:])
            if old in gold and old not in taken:
                pairs.append((name, old))
                taken.add(old)
                break
    return pairs


def main() -> int:
    parser = argparse.ArgumentParser()
    parser.add_argument("--rev", required=True, help="revision of the gold sources")
    parser.add_argument("--top", required=True)
    parser.add_argument("--define", action="append", default=[], help="size set, such as RL_LAYOUT")
    parser.add_argument("--build", default="build/equiv")
    parser.add_argument("--seq", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1500)
    args = parser.parse_args()

    work = Path(args.build).resolve() / "_".join([args.top] + args.define)
    work.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()

    # Gold from the revision, gate from the working tree
    export(args.rev, work / "gold_tree")
    gold = read(work / "gold_tree", args.top, args.define, work, "gold")
    gate = read(ROOT, args.top, args.define, work, "gate")
    pairs = renames(gold, gate)
    unpaired = sorted(gold - gate - {old for _, old in pairs})
    print(f"{len(pairs)} gate names renamed, gold names without a partner: {', '.join(unpaired) or 'none'}")

    # The RAM wrappers are black boxes on both sides. expose turns each into
    # ports named after its instance, so the RAM inputs are compared as outputs
    # and the RAM outputs are shared inputs.
    boxes = " ".join(f"t:{ram}" for ram in RAMS)
    lines = [f"read_rtlil {work / 'gold'}.il", f"rename {args.top} gold", "cd gold", f"expose -evert {boxes}", "cd ..",
             "design -stash gold",
             f"read_rtlil {work / 'gate'}.il", f"rename {args.top} gate", "cd gate"]
    lines += [f"rename {new} {old}" for new, old in pairs]
    lines += [f"expose -evert {boxes}", "cd ..", "design -stash gate",
              "design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
              "dffunmap",
              "equiv_make gold gate equiv", "hierarchy -top equiv", "opt_clean",
              f"equiv_simple -seq {args.seq}", "equiv_status -assert"]
    (work / "equiv.ys").write_text("\n".join(lines) + "\n")

    try:
        done = subprocess.run(["yosys", "-q", "-l", str(work / "equiv.log"), str(work / "equiv.ys")],
                              capture_output=True, text=True, timeout=args.timeout)
    except subprocess.TimeoutExpired:
        print(f"equiv {args.top}: undecided (time-out after {args.timeout} s)")
        return 1
    log = (work / "equiv.log").read_text()
    seconds = time.monotonic() - start
    if done.returncode == 0 and "Equivalence successfully proven!" in log:
        cells = re.findall(r"Of those cells (\d+) are proven", log)
        print(f"equiv {args.top}: proved ({cells[-1]} $equiv cells) in {seconds:.0f} s")
        return 0
    unproven = list(dict.fromkeys(re.findall(r"Unproven \$equiv \S+ \\?(\S+)_gold", log)))
    print(f"equiv {args.top}: not proved ({', '.join(unproven[:4]) or 'see equiv.log'}) in {seconds:.0f} s")
    return 1


if __name__ == "__main__":
    sys.exit(main())
