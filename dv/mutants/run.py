#!/usr/bin/env python3
"""Apply each planted fault of the mutant table to a copy of its file and run its test.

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
RESULT_LINE = re.compile(r"^(?:\S+: )?(\d+) passed, (\d+) failed", re.MULTILINE)
COCOTB_LINE = re.compile(r"TESTS=(\d+) PASS=(\d+) FAIL=(\d+)")


def command_for(test: str, build: Path, planted: str):
    kind, _, name = test.partition(":")
    if kind == "top":
        return [sys.executable, "dv/cocotb/run_tests.py", "--build", str(build), "--jobs", "1",
                "--replace", planted, name]
    unit, _, case = name.partition(":")
    cmd = [sys.executable, f"dv/unit/{unit}/run.py", "--build", str(build), "--replace", planted]
    if case:
        cmd += ["--test", case]
    return cmd


def plant(row, folder: Path):
    """Write the row's file with its fault under folder; None if its line is gone."""
    lines = (ROOT / row["file"]).read_text().splitlines(keepends=True)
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
            return None
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path = folder / row["file"]
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("".join(lines))
    return f"{row['file']}={path}"


def testbench(row):
    return row["test"].rsplit(":", 1)[0]


def run_one(row, work: Path, timeout: int):
    folder = work / f"m{row['id']}"
    shutil.rmtree(folder, ignore_errors=True)
    planted = plant(row, folder)
    if planted is None:
        return row, "line gone", ""

    try:
        done = subprocess.run(command_for(row["test"], folder / "build", planted), cwd=ROOT,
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

    # One row of each testbench first, so that the rows after it find the
    # unchanged part of their build in the compiler cache
    first = {}
    for row in rows:
        first.setdefault(testbench(row), row)
    rows = list(first.values()) + [row for row in rows if row not in first.values()]

    work = Path(args.build).resolve()
    work.mkdir(parents=True, exist_ok=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run_one(row, work, args.timeout), rows))
    results.sort(key=lambda result: int(result[0]["id"]))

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
