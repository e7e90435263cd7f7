#!/usr/bin/env python3
"""Prove planted faults equivalent to the design.

Each row listed in equivalent.tsv has a configuration in eqy/: m<id>.eqy for
eqy, or m<id>.ys, a Yosys script built on equiv_make and equiv_simple, for a
module whose eqy partitioning is too large to finish. In both, {gold}, {gate}
and {eqy} stand for the repository, a copy of its sources with the fault
planted and the folder of the configurations. A row passes only when every
partition or every $equiv cell is proved.
"""

import argparse
import csv
import re
import shutil
import subprocess
import sys
from pathlib import Path

from run import EQUIVALENT, ROOT, TABLE, plant

EQY_DIR = ROOT / "dv" / "mutants" / "eqy"
COPY_ITEMS = ["rtl", "syn"]


def make_copy(row, copy: Path) -> bool:
    """Copy the sources to copy and plant the row's fault; False if its line is gone."""
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for item in COPY_ITEMS:
        shutil.copytree(ROOT / item, copy / item)
    return plant(row, copy) is not None


def prove(row, work: Path, jobs: int, timeout: int) -> str:
    templates = [EQY_DIR / f"m{row['id']}{suffix}" for suffix in (".eqy", ".ys")]
    templates = [path for path in templates if path.exists()]
    if len(templates) != 1:
        return "no single configuration"
    template = templates[0]
    copy = work / f"m{row['id']}" / "gate"
    if not make_copy(row, copy):
        return "line gone"

    text = template.read_text()
    text = text.replace("{gold}", str(ROOT)).replace("{gate}", str(copy)).replace("{eqy}", str(EQY_DIR))
    config = work / f"m{row['id']}" / template.name
    config.write_text(text)
    if template.suffix == ".eqy":
        command = ["eqy", "-f", "-j", str(jobs), config.name]
        passed = [r"DONE \(PASS, rc=0\)", r"Successfully proved designs equivalent"]
    else:
        command = ["yosys", "-q", "-l", "yosys.log", config.name]
        passed = [r"Equivalence successfully proven!"]

    try:
        done = subprocess.run(command, cwd=config.parent, capture_output=True, text=True, timeout=timeout)
    except FileNotFoundError:
        return f"{command[0]} not found"
    except subprocess.TimeoutExpired:
        return "undecided (time-out)"
    log = done.stdout + done.stderr
    if template.suffix == ".ys" and (config.parent / "yosys.log").exists():
        log += (config.parent / "yosys.log").read_text()
    (config.parent / "prove.log").write_text(log)
    if done.returncode == 0 and all(re.search(pattern, log) for pattern in passed):
        return "proved"
    failed = re.findall(r"Failed to prove equivalence of partition (\S+)", log)
    failed += re.findall(r"Of those cells \d+ are proven and (\d+) are unproven", log)
    if done.returncode != 0:
        failed.append(f"rc={done.returncode}")
    return "not proved" + (f" ({', '.join(failed[:4])})" if failed else "")


def main() -> int:
    parser = argparse.ArgumentParser()
    parser.add_argument("--ids", nargs="*", help="prove only these rows")
    parser.add_argument("--build", default="build/proofs")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=3600)
    args = parser.parse_args()

    with EQUIVALENT.open() as handle:
        listed = [row["id"] for row in csv.DictReader(handle, delimiter="\t")]
    with TABLE.open() as handle:
        rows = [row for row in csv.DictReader(handle, delimiter="\t") if row["id"] in listed]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print("no row selected")
        return 1

    work = Path(args.build).resolve()
    proved = 0
    for row in rows:
        verdict = prove(row, work, args.jobs, args.timeout)
        print(f"mutant {row['id']:>3} {row['unit']:<6} {row['file']}:{row['line']} {verdict}")
        proved += verdict == "proved"
    print(f"equivalence proofs: {proved} passed, {len(rows) - proved} failed")
    return 0 if proved == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
