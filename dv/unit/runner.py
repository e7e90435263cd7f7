"""Build one unit testbench with Verilator and run its cocotb tests.

Every unit folder under dv/unit holds its testbench, its test modules and a
run.py of a few lines that describes the unit and hands it to main():

    import sys
    from pathlib import Path

    sys.path.append(str(Path(__file__).resolve().parents[1]))
    from runner import Unit, main

    UNIT = Unit(
        name="l2_wt",
        top="tb_l2_wt",
        sources=["rtl/rl_pkg.sv", "rtl/common/*.sv", "dv/unit/l2_wt/tb_l2_wt.sv"],
        tests=["test_l2_wt"],
    )

    if __name__ == "__main__":
        sys.exit(main(UNIT))

The name is the folder's name. Sources are paths from the repository root, in
compile order, and a pattern with * stands for its files in name order. Test
modules are imported from the unit folder. The other fields (extra Verilator
arguments, parameters, timescale, seeds) have defaults that suit most units; a
file named in build_args takes an absolute path (ROOT / ...). Every run.py
takes --build, --test (one test or a comma-separated list) and --seed.
--replace FILE=PATH builds with PATH in place of the source FILE, which is how
the planted faults are built.

To join the suite, the unit's name goes into UNITS in the Makefile, which runs
`python3 dv/unit/<name>/run.py --build <build>/unit/<name>`. Planted faults of
the unit name their tests as unit:<name>:<test>, and the unit goes into
MUTANT_UNITS once its own tests pass.

--size names a reduced size set of rl_pkg (RL_LAYOUT, RL_FORMAL): the
testbench is built with that define, and the tests read the set's counts
through sizes.py.

A run prints "<name>: N passed, N failed" from the results file and fails when
a test failed, no test ran or the simulator left no results file.
"""

import argparse
import os
import sys
import xml.etree.ElementTree as ElementTree
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
UNIT_DIR = ROOT / "dv" / "unit"
BASE_BUILD_ARGS = ["--assert", "--x-assign", "unique", "--x-initial", "unique"]
# Verilator threads for a large unit, at most four and no more than the machine has
VERILATOR_JOBS = ["-j", str(min(4, len(os.sched_getaffinity(0))))]
# With --coverage the simulator leaves coverage.dat in the build folder
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]


@dataclass
class Unit:
    name: str
    top: str
    sources: list
    tests: list
    build_args: list = field(default_factory=list)
    parameters: dict = field(default_factory=dict)
    timescale: tuple = None
    # Python random seed given to cocotb; None lets cocotb pick one
    seed: int = None
    # Verilator seed; None means the Python seed plus one, or none at all
    sim_seed: int = None


def source_paths(unit, replace=()):
    swap = {}
    for pair in replace:
        name, _, path = pair.partition("=")
        swap[ROOT / name] = Path(path).resolve()
    paths = []
    for name in unit.sources:
        if "*" in name:
            found = sorted(ROOT.glob(name))
            if not found:
                raise FileNotFoundError(f"{unit.name}: no source matches {name}")
            paths += found
        else:
            paths.append(ROOT / name)
    missing = set(swap) - set(paths)
    if missing:
        raise FileNotFoundError(f"{unit.name}: no source to replace: {' '.join(map(str, missing))}")
    return [swap.get(path, path) for path in paths]


def count_results(results):
    """Passed, failed and skipped test cases of a cocotb results file."""
    passed = failed = skipped = 0
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        if case.find("failure") is not None or case.find("error") is not None:
            failed += 1
        elif case.find("skipped") is not None:
            skipped += 1
        else:
            passed += 1
    return passed, failed, skipped


def main(unit, argv=None):
    parser = argparse.ArgumentParser(description=f"Build and run the {unit.name} unit tests.")
    parser.add_argument("--build", default=f"build/unit/{unit.name}", help="build folder")
    parser.add_argument("--test", default=None, help="run only this test (or a comma-separated list)")
    parser.add_argument("--seed", default=unit.seed, type=int, help="Python random seed")
    parser.add_argument("--coverage", action="store_true", help="build with line and user coverage")
    parser.add_argument("--size", default="", help="size set of rl_pkg to build with (RL_LAYOUT, RL_FORMAL)")
    parser.add_argument("--replace", action="append", default=[], metavar="FILE=PATH",
                        help="build with PATH in place of the source FILE")
    args = parser.parse_args(argv)

    from cocotb_tools.runner import get_runner

    build = Path(args.build).resolve()
    results = build / "results.xml"
    results.unlink(missing_ok=True)
    (build / "coverage.dat").unlink(missing_ok=True)

    # The simulator takes its Python path from ours
    here = str(UNIT_DIR / unit.name)
    if here not in sys.path:
        sys.path.insert(0, here)

    plusargs = ["+verilator+rand+reset+2"]
    if unit.sim_seed is not None:
        plusargs.append(f"+verilator+seed+{unit.sim_seed}")
    elif args.seed is not None:
        plusargs.append(f"+verilator+seed+{args.seed + 1}")

    runner = get_runner("verilator")
    runner.build(
        sources=source_paths(unit, args.replace),
        hdl_toplevel=unit.top,
        build_dir=build,
        build_args=BASE_BUILD_ARGS + unit.build_args + (COVERAGE_ARGS if args.coverage else [])
        + ([f"-D{args.size}"] if args.size else []),
        parameters=unit.parameters,
        timescale=unit.timescale,
        always=True,
    )
    # A simulator that stops on an assertion exits with an error after
    # writing its results, which are still counted
    try:
        runner.test(
            hdl_toplevel=unit.top,
            test_module=unit.tests,
            test_dir=build,
            build_dir=build,
            testcase=args.test,
            seed=args.seed,
            plusargs=plusargs,
            extra_env={"PYTHONDONTWRITEBYTECODE": "1", "RL_SIZE": args.size},
            results_xml=str(results),
        )
        simulator_failed = False
    except RuntimeError as error:
        print(f"{unit.name}: {error}")
        simulator_failed = True

    if not results.is_file():
        print(f"{unit.name}: the simulator left no results file")
        return 1
    passed, failed, skipped = count_results(results)
    if passed + failed == 0:
        print(f"{unit.name}: no test ran")
    print(f"{unit.name}: {passed} passed, {failed} failed" + (f", {skipped} skipped" if skipped else ""))
    return 1 if failed or simulator_failed or passed + failed == 0 else 0
