#!/usr/bin/env python3
"""Build the Rillet-L2 testbench with Verilator once and run the top-level tests."""

import argparse
import json
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path
from xml.etree import ElementTree

import cocotb_tools.runner
from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
UNIT_DIR = ROOT / "dv" / "unit"
TOPLEVEL = "rl_tb_top"
TEST_TIMEOUT_S = 900
KNOWN_FAILURES = HERE / "known_failures.txt"
FIGURE = r"[0-9]+(?:\.[0-9]+)?"
LISTED_BOUND = re.compile(f"(at most|at least) ({FIGURE})")

BUILD_ARGS = [
    "--assert",
    "-Wno-fatal",
    "--x-assign", "unique",
    "--x-initial", "unique",
    # Small C++ files so the compile spreads over all cores
    "--output-split", "3000",
    "--output-split-cfuncs", "3000",
]
PLUSARGS = ["+verilator+rand+reset+2"]
# With --coverage each test leaves coverage.dat in its test folder
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]

# Tests that also run at a reduced size set of rl_pkg. They read the set's
# counts through sizes.py, and every other test assumes the product sizes.
SIZE_TESTS = {
    "RL_FORMAL": ("test_window_hold_progress", "test_reset_one_cycle"),
}

# The requirements' targets: the test that measures each and the label of its figure
TARGETS = {
    "test_target_hit_bandwidth": "L2 hit bandwidth",
    "test_dr11_streaming_misses": "Miss streaming, DRAM R data-busy (worse port)",
    "test_target_hot_atomics": "Hot-address FP32 atomics at one bank",
    "test_target_fence_latency": "Release fence latency after the last older store acknowledgment (worst)",
}
BOUNDS = ("at least", "at most")

# Tests of half a minute or more, longest first, start before the others so
# the parallel run ends sooner
LONG_FIRST = ("test_litmus_system_", "test_system_mp_cu_to_host", "test_litmus_", "test_random_", "test_dr03_",
              "test_release_behind_full_bank", "test_lb_", "test_acquire_during_fill", "test_mp_", "test_target_",
              "test_atomic_cas_dirty", "test_dr04_", "test_dr09_", "test_system_acquire_refill", "test_dr11_",
              "test_system_write_through")

TEST_PATTERN = re.compile(r"^@cocotb\.test\(.*\)\s*\nasync def (test_\w+)\(", re.MULTILINE)


def read_file_list(path):
    files = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].split("//", 1)[0].strip()
        if line:
            files.append(ROOT / line)
    return files


def sources(replace=()):
    """The file lists, with PATH in place of FILE for each FILE=PATH of replace."""
    paths = read_file_list(ROOT / "rtl" / "rl.f") + read_file_list(ROOT / "dv" / "rtl_tb.f")
    swap = {ROOT / name: Path(path).resolve() for name, _, path in (pair.partition("=") for pair in replace)}
    missing = set(swap) - set(paths)
    if missing:
        raise ValueError(f"no source to replace: {' '.join(map(str, missing))}")
    return [swap.get(path, path) for path in paths]


def all_tests():
    """Test name to module, for every cocotb test module beside this script."""
    modules = {}
    for path in sorted(HERE.glob("test_*.py")):
        for name in TEST_PATTERN.findall(path.read_text()):
            if name in modules:
                raise ValueError(f"test {name} is defined in {modules[name]} and {path.stem}")
            modules[name] = path.stem
    return modules


def ordered(names):
    def rank(name):
        return next((index for index, prefix in enumerate(LONG_FIRST) if name.startswith(prefix)), len(LONG_FIRST))
    return sorted(names, key=lambda name: (rank(name), name))


def number_of(text):
    value = float(text)
    return int(value) if value.is_integer() else value


def known_failures():
    """Listed test name to its entry. A line is the name, the failure message with {} in place of
    the figure, the bound on that figure ("at most N" or "at least N") and the reason, separated
    by tabs."""
    listed = {}
    if not KNOWN_FAILURES.exists():
        return listed
    for number, line in enumerate(KNOWN_FAILURES.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split("\t")]
        bound = LISTED_BOUND.fullmatch(fields[2]) if len(fields) == 4 else None
        if bound is None or not all(fields) or fields[1].count("{}") != 1:
            raise ValueError(f"{KNOWN_FAILURES.name} line {number}: expected a test name, a failure message "
                             "with {} for its figure, a bound (at most N or at least N) and a reason, "
                             "separated by tabs")
        name, message, _, reason = fields
        before, _, after = message.partition("{}")
        pattern = re.compile(re.escape(before) + f"({FIGURE})" + re.escape(after))
        listed[name] = dict(message=message, pattern=pattern, bound=bound.group(1), limit=number_of(bound.group(2)),
                            reason=reason)
    return listed


def failures_of(results):
    """Exception type and message of every failed or errored test case of a results file."""
    found = []
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        for element in (case.find("failure"), case.find("error")):
            if element is not None:
                found.append((element.get("type", ""), element.get("message", "")))
    return found


def listed_figure(entry, failures):
    """The figure of a failure that is exactly the listed assertion within its bound, else None.
    A time-out, a crash, a watchdog or any other assertion never matches."""
    if len(failures) != 1 or failures[0][0] != "AssertionError":
        return None
    match = entry["pattern"].match(failures[0][1])
    if match is None:
        return None
    figure = number_of(match.group(1))
    within = figure <= entry["limit"] if entry["bound"] == "at most" else figure >= entry["limit"]
    return figure if within else None


def build(build_dir, jobs, coverage=False, replace=(), size=""):
    # The runner caps the C++ compile at four jobs unless told otherwise
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = jobs
    runner = get_runner("verilator")
    vlt = ROOT / "lint" / "verilator.vlt"
    extra = [str(vlt)] if vlt.exists() else []
    log = build_dir / "build.log"
    build_dir.mkdir(parents=True, exist_ok=True)
    try:
        runner.build(
            sources=[str(path) for path in sources(replace)],
            hdl_toplevel=TOPLEVEL,
            build_args=BUILD_ARGS + extra + (COVERAGE_ARGS if coverage else [])
            + ([f"-D{size}"] if size else []),
            build_dir=build_dir / "verilator",
            timescale=("1ns", "1ps"),
            log_file=log,
        )
    except (RuntimeError, SystemExit, subprocess.CalledProcessError, OSError, ValueError) as error:
        print(f"build failed: {error}")
        if log.exists():
            print("\n".join(log.read_text().splitlines()[-40:]))
        return False
    return True


def run_one(build_dir, module, name, size=""):
    """Run one test in its own simulator process; returns (passed, ran, figures, seconds, reason).
    ran is false when the test never started, which no known-failure entry excuses."""
    test_dir = build_dir / "tests" / name
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    figures = test_dir / "figures.json"
    for stale in (results, figures, test_dir / "coverage.dat"):
        stale.unlink(missing_ok=True)
    start = time.time()
    command = [sys.executable, str(Path(__file__).resolve()), "--build", str(build_dir), "--worker", name,
               "--module", module, "--size", size]
    try:
        with open(test_dir / "sim.log", "w") as log:
            subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=TEST_TIMEOUT_S, check=False)
    except subprocess.TimeoutExpired:
        return False, True, {}, time.time() - start, "timed out"
    try:
        count, failed = get_results(results)
    except RuntimeError:
        return False, False, {}, time.time() - start, "no results"
    found = json.loads(figures.read_text()) if figures.exists() else {}
    if count == 0:
        return False, False, found, time.time() - start, "did not run"
    return failed == 0, True, found, time.time() - start, ""


def shown(value):
    if isinstance(value, int):
        return str(value)
    return f"{value:.1f}" if abs(value) >= 10 else f"{value:.3f}"


def verdict(figure):
    """PASS or MISS for a recorded figure, or None when it cannot be read."""
    try:
        value = float(figure["value"])
        required = float(figure["required"])
        bound = figure.get("bound", "at least")
    except (KeyError, TypeError, ValueError):
        return None
    if bound not in BOUNDS:
        return None
    met = value >= required if bound == "at least" else value <= required
    return "PASS" if met else "MISS"


def summarize_targets(names, figures):
    """Print every target of the selected tests and any other recorded figure. Returns the
    targets without a usable figure and those that missed. A test that misses its target fails
    on its own, so only a missing figure fails the run here."""
    selected = [name for name in TARGETS if name in names]
    labels = set(TARGETS.values())
    others = [label for label in figures if label not in labels]
    if not selected and not others:
        return [], []
    print()
    print("Target figures")
    unmeasured = []
    missed = []
    for name, label in TARGETS.items():
        if name not in selected:
            print(f"  {label}: not run in this selection")
            continue
        figure = figures.get(label)
        result = verdict(figure) if figure is not None else None
        if result is None:
            print(f"  {label}: unmeasured ({name} recorded no usable figure) FAIL")
            unmeasured.append(name)
            continue
        print(f"  {label}: {shown(figure['value'])} {figure['unit']} "
              f"(requirement {figure.get('bound', 'at least')} {figure['required']} {figure['unit']}) {result}")
        if result == "MISS":
            missed.append(name)
    for label in others:
        figure = figures[label]
        result = verdict(figure)
        if result is None:
            print(f"  {label}: unreadable figure {figure} FAIL")
            unmeasured.append(label)
        else:
            print(f"  {label}: {shown(figure['value'])} {figure['unit']} "
                  f"(requirement {figure.get('bound', 'at least')} {figure['required']} {figure['unit']}) {result}")
    return unmeasured, missed


def worker(build_dir, module, name, size=""):
    # The simulator takes its Python path from ours
    if str(UNIT_DIR) not in sys.path:
        sys.path.append(str(UNIT_DIR))
    runner = get_runner("verilator")
    test_dir = build_dir / "tests" / name
    runner.test(
        test_module=module,
        hdl_toplevel=TOPLEVEL,
        hdl_toplevel_lang="verilog",
        testcase=name,
        build_dir=build_dir / "verilator",
        test_dir=test_dir,
        results_xml=str(test_dir / "results.xml"),
        plusargs=PLUSARGS,
        seed=1,
        extra_env={"RL_FIGURES": str(test_dir / "figures.json"), "RL_SIZE": size},
    )


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("tests", nargs="*", help="test names (default: all)")
    parser.add_argument("--build", default=str(ROOT / "build" / "sim"), help="build folder")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1, help="tests run in parallel")
    parser.add_argument("--coverage", action="store_true", help="build with line and user coverage")
    parser.add_argument("--size", default="", choices=[""] + sorted(SIZE_TESTS),
                        help="size set of rl_pkg to build with; runs only the tests listed for it")
    parser.add_argument("--replace", action="append", default=[], metavar="FILE=PATH",
                        help="build with PATH in place of the source FILE (planted faults)")
    parser.add_argument("--worker", help=argparse.SUPPRESS)
    parser.add_argument("--module", help=argparse.SUPPRESS)
    args = parser.parse_args()
    build_dir = Path(args.build).resolve()

    if args.worker:
        worker(build_dir, args.module, args.worker, args.size)
        return 0

    try:
        modules = all_tests()
        listed = known_failures()
    except ValueError as error:
        print(error)
        print("0 passed, 0 failed")
        return 1
    sized = SIZE_TESTS.get(args.size)
    names = ordered(args.tests or (sized if sized is not None else modules))
    unknown = [name for name in names if name not in modules]
    if unknown:
        print(f"unknown tests: {' '.join(unknown)}")
        print("0 passed, 0 failed")
        return 1
    if sized is not None and set(names) - set(sized):
        print(f"tests not listed for {args.size}: {' '.join(sorted(set(names) - set(sized)))}")
        print("0 passed, 0 failed")
        return 1
    stale = sorted(name for name in listed if name not in modules)
    if stale:
        print(f"{KNOWN_FAILURES.name} lists tests that do not exist: {' '.join(stale)}")
    if not build(build_dir, max(1, args.jobs), args.coverage, args.replace, args.size):
        print("0 passed, 0 failed")
        return 1

    passed = []
    failed = []
    expected = []
    figures = {}
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {name: pool.submit(run_one, build_dir, modules[name], name, args.size) for name in names}
        for name in names:
            ok, ran, found, seconds, reason = futures[name].result()
            figures.update(found)
            note = f" ({reason})" if reason else ""
            if name in listed and ok:
                print(f"passed (listed as known failure) {name} {seconds:.0f} s", flush=True)
                passed.append(name)
            elif name in listed and ran and not reason:
                entry = listed[name]
                failures = failures_of(build_dir / "tests" / name / "results.xml")
                figure = listed_figure(entry, failures)
                if figure is not None:
                    print(f"known failure {name} {seconds:.0f} s ({shown(figure)}, listed {entry['bound']} "
                          f"{shown(entry['limit'])}): {entry['reason']}", flush=True)
                    expected.append(name)
                else:
                    got = "; ".join(f"{kind}: {message.splitlines()[0] if message else ''}"
                                    for kind, message in failures)
                    print(f"FAIL {name} {seconds:.0f} s (not the listed failure \"{entry['message']}\" "
                          f"{entry['bound']} {shown(entry['limit'])}: {got})", flush=True)
                    failed.append(name)
            else:
                print(f"{'PASS' if ok else 'FAIL'} {name} {seconds:.0f} s{note}", flush=True)
                (passed if ok else failed).append(name)

    unmeasured, missed = summarize_targets(names, figures)
    if failed or expected or unmeasured:
        print()
    if failed:
        print("Failed: " + " ".join(failed))
        print(f"Logs are in {build_dir / 'tests'}")
    if expected:
        print(f"Known failures ({len(expected)}): " + " ".join(expected))
    if unmeasured:
        print("Unmeasured targets: " + " ".join(unmeasured))
    if missed:
        print("Missed targets: " + " ".join(missed))
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 0 if (passed or expected) and not failed and not unmeasured else 1


if __name__ == "__main__":
    sys.exit(main())
