#!/usr/bin/env python3
"""Apply each planted fault of the mutant table to a copy and run its test.

A mutant is killed only when its test runs and reports a failure (a check or
the cycle watchdog). A build error or a wall-clock time-out is not a kill.
"""

import argparse
import csv
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.tsv"
MAX_WAIVERS = 2
COPY_ITEMS = ["rtl", "dv", "lint", "syn", "sw", "Makefile"]
RESULT_LINE = re.compile(r"^(?:\S+: )?(\d+) passed, (\d+) failed", re.MULTILINE)
COCOTB_LINE = re.compile(r"TESTS=(\d+) PASS=(\d+) FAIL=(\d+)")


def command_for(test: str, build: Path):
    kind, _, name = test.partition(":")
    if kind == "top":
        return [sys.executable, "dv/cocotb/run_tests.py", "--build", str(build), "--jobs", "1", "--test", name]
    unit, _, case = name.partition(":")
    cmd = [sys.executable, f"dv/unit/{unit}/run.py", "--build", str(build)]
    if case:
        cmd += ["--test", case]
    return cmd


def make_copy(row, copy: Path) -> bool:
    """Copy the repository to copy and plant the row's fault; False if its line is gone."""
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for item in COPY_ITEMS:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, copy / item, ignore=shutil.ignore_patterns("__pycache__"))
        elif source.exists():
            shutil.copy2(source, copy / item)

    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].split("//")[0].strip() != row["old"]:
        # The line may have moved: take the one copy of its text within 20
        # lines of where it was drawn, or the only copy in the file
        same = [number for number, text in enumerate(lines) if text.split("//")[0].strip() == row["old"]]
        near = [number for number in same if abs(number - index) <= 20]
        if len(near) == 1:
            index = near[0]
        elif len(same) == 1:
            index = same[0]
        else:
            return False
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return True


def run_one(row, work: Path, timeout: int):
    copy = work / f"m{row['id']}"
    if not make_copy(row, copy):
        return row, "line gone", ""

    try:
        done = subprocess.run(command_for(row["test"], copy / "build" / "sim"), cwd=copy,
                              capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return row, "survived (wall-clock time-out)", ""
    log = done.stdout + done.stderr
    (work / f"m{row['id']}.log").write_text(log)
    failures = [int(m.group(2)) for m in RESULT_LINE.finditer(log)]
    failures += [int(m.group(3)) for m in COCOTB_LINE.finditer(log)]
    if not failures:
        return row, "no build or no result", log[-400:]
    if max(failures) > 0:
        return row, "killed", ""
    return row, "survived", ""


def main() -> int:
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="*", help="run only rows of these units")
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1200)
    args = parser.parse_args()

    with TABLE.open() as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    if args.units is not None:
        rows = [row for row in rows if row["unit"] in args.units]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print("no mutant selected")
        return 1

    waived = {}
    for path in (WAIVERS, EQUIVALENT):
        if path.exists():
            with path.open() as handle:
                waived.update({row["id"]: row["reason"] for row in csv.DictReader(handle, delimiter="\t")})
    with WAIVERS.open() as handle:
        if len(list(csv.DictReader(handle, delimiter="\t"))) > MAX_WAIVERS:
            print(f"more than {MAX_WAIVERS} waived mutants")
            return 1
    skipped = [row for row in rows if row["id"] in waived]
    rows = [row for row in rows if row["id"] not in waived]
    for row in skipped:
        print(f"mutant {row['id']:>3} {row['unit']:<6} not run: {waived[row['id']][:90]}")

    work = Path(args.build).resolve()
    work.mkdir(parents=True, exist_ok=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run_one(row, work, args.timeout), rows))

    killed = 0
    for row, verdict, detail in results:
        print(f"mutant {row['id']:>3} {row['unit']:<6} {row['file']}:{row['line']} {row['operator']:<16} {verdict}")
        if detail:
            print(detail)
        killed += verdict == "killed"
    print(f"mutants: {killed} passed, {len(results) - killed} failed")
    return 0 if killed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
