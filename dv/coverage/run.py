#!/usr/bin/env python3
"""Run the unit and top-level suites with coverage, merge the data and report on the RTL."""

import argparse
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]

# A unit's run.py goes through the shared runner, whose build would use four
# compile jobs, so each unit is started with a cap of one
UNIT_START = (
    "import runpy, sys, cocotb_tools.runner as runner\n"
    "runner.MAX_PARALLEL_BUILD_JOBS = 1\n"
    "sys.argv = sys.argv[1:]\n"
    "runpy.run_path(sys.argv[0], run_name='__main__')\n"
)


def run_unit(build, unit):
    folder = build / "unit" / unit
    folder.mkdir(parents=True, exist_ok=True)
    command = [sys.executable, "-c", UNIT_START, str(ROOT / "dv" / "unit" / unit / "run.py"),
               "--coverage", "--build", str(folder)]
    with open(build / f"unit_{unit}.log", "w") as log:
        result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT, check=False)
    lines = (build / f"unit_{unit}.log").read_text().splitlines()
    summary = next((line for line in reversed(lines) if line.startswith(f"{unit}: ")), f"{unit}: no summary")
    return result.returncode == 0, summary


def data_files(build, units):
    """Coverage data of every test that left results, and the problems found."""
    found = []
    problems = []
    for results in sorted((build / "top" / "tests").glob("*/results.xml")):
        data = results.parent / "coverage.dat"
        if data.is_file():
            found.append(data)
        else:
            problems.append(f"top-level test {results.parent.name} left no coverage data")
    if not found:
        problems.append("no top-level test left coverage data")
    for unit in units:
        data = build / "unit" / unit / "coverage.dat"
        if data.is_file():
            found.append(data)
        else:
            problems.append(f"unit {unit} left no coverage data")
    return found, problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(ROOT / "build" / "coverage"), help="build folder")
    parser.add_argument("--jobs", type=int, default=3, help="simulations run in parallel")
    parser.add_argument("--units", nargs="*", default=[], help="unit folders of dv/unit")
    parser.add_argument("--report-only", action="store_true", help="merge and report the data of a previous run")
    args = parser.parse_args()
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    jobs = max(1, args.jobs)
    problems = []

    tool = shutil.which("verilator_coverage")
    if tool is None:
        print("coverage: verilator_coverage not found")
        return 1

    if not args.report_only:
        for stale in build.rglob("coverage.dat"):
            stale.unlink()

        # Units first, then the top level with every job
        with ThreadPoolExecutor(max_workers=jobs) as pool:
            outcomes = list(pool.map(lambda unit: run_unit(build, unit), args.units))
        for unit, (ok, summary) in zip(args.units, outcomes):
            print(summary, flush=True)
            if not ok:
                problems.append(f"unit {unit} failed (log {build / f'unit_{unit}.log'})")

        top = subprocess.run([sys.executable, str(ROOT / "dv" / "cocotb" / "run_tests.py"), "--coverage",
                              "--build", str(build / "top"), "--jobs", str(jobs)], cwd=ROOT, check=False)
        if top.returncode != 0:
            problems.append("the top-level suite failed")

    found, missing = data_files(build, args.units)
    problems += missing
    merged = build / "merged.dat"
    info = build / "merged.info"
    annotated = build / "annotated"
    for stale in (merged, info):
        stale.unlink(missing_ok=True)
    shutil.rmtree(annotated, ignore_errors=True)
    steps = (
        [tool, "--write", str(merged)] + [str(path) for path in found],
        [tool, "--write-info", str(info), str(merged)],
        [tool, "--annotate", str(annotated), "--annotate-min", "1", str(merged)],
    )
    for step in steps:
        result = subprocess.run(step, cwd=ROOT, capture_output=True, text=True, check=False)
        if result.returncode != 0:
            problems.append(f"{' '.join(step[:2])} failed: {result.stderr.strip()[-400:]}")
            break
    print(f"\nMerged {len(found)} coverage data files into {merged}; annotated sources in {annotated}\n",
          flush=True)

    report = subprocess.run([sys.executable, str(HERE / "report.py"), "--info", str(info), "--data", str(merged),
                             "--tests", str(build / "top" / "tests"), "--uncovered"], cwd=ROOT, check=False)
    if report.returncode != 0:
        problems.append("the report failed")
    for problem in problems:
        print(f"coverage: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
