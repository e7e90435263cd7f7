#!/usr/bin/env python3
"""Run the SymbiYosys proofs of dv/formal.

Every proof is one task of a .sby file in this folder. A proof counts as
passed only when SymbiYosys ends it with PASS; a failure, an error, an
undecided induction or a time-out fails the run. The script prints one line a
proof with its kind and wall-clock time, then "formal: N passed, N failed".
"""

import argparse
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent

# Name, .sby file, task, what kind of proof it is, longest first by the
# times of a two-core run, so the last proofs to start are short
PROOFS = [
    ("scope_bound", "scope.sby", "bound", "bounded (abc bmc3, depth 32)"),
    ("xbar_rsp_port_small", "xbar_rsp_port.sby", "small", "unbounded (abc pdr)"),
    ("scope_fair", "scope.sby", "fair", "unbounded (abc pdr)"),
    ("l2_mshr_bursts", "l2_mshr.sby", "bursts", "bounded (abc bmc3, depth 13)"),
    ("l1_mshr", "l1_mshr.sby", "prove", "unbounded (abc pdr)"),
    ("sys_gen_cover_small", "sys_gen.sby", "cover_small", "cover, depth 50"),
    ("sys_gen_progress_small", "sys_gen.sby", "progress_small", "bounded (abc bmc3, depth 64)"),
    ("l2_wt_cover", "l2_wt.sby", "cover", "cover, depth 48"),
    ("l2_mshr", "l2_mshr.sby", "prove", "unbounded (abc pdr)"),
    ("scope_safety", "scope.sby", "safety", "unbounded (abc pdr)"),
    ("xbar_req_bank", "xbar_req_bank.sby", "prove", "unbounded (abc pdr)"),
    ("l2_mshr_cover", "l2_mshr.sby", "cover", "cover, depth 24"),
    ("l2_pipe_replay", "l2_pipe_replay.sby", "induct", "unbounded (smtbmc k-induction, depth 4)"),
    ("xbar_req_bank_cover", "xbar_req_bank.sby", "cover", "cover, depth 16"),
    ("l2_pipe_replay_cover", "l2_pipe_replay.sby", "cover", "cover, depth 24"),
    ("l2_pipe_replay_progress", "l2_pipe_replay.sby", "progress", "bounded (smtbmc yices, depth 24)"),
    ("l2_wt", "l2_wt.sby", "prove", "unbounded (smtbmc k-induction, depth 8)"),
    ("scope_cover", "scope.sby", "cover", "cover, depth 16"),
    ("l1_mshr_cover", "l1_mshr.sby", "cover", "cover, depth 24"),
    ("xbar_rsp_port_cover", "xbar_rsp_port.sby", "cover", "cover, depth 16"),
    ("arb_age16", "arb.sby", "age16", "unbounded (abc pdr)"),
    ("fifo_depth3", "fifo.sby", "depth3", "unbounded (abc pdr)"),
    ("fifo_depth4", "fifo.sby", "depth4", "unbounded (abc pdr)"),
    ("arb_age3", "arb.sby", "age3", "unbounded (abc pdr)"),
    ("sys_gen_safety", "sys_gen.sby", "safety", "unbounded (smtbmc k-induction, depth 6)"),
    ("sys_gen_safety_small", "sys_gen.sby", "safety_small", "unbounded (smtbmc k-induction, depth 6)"),
    ("fifo_cover", "fifo.sby", "cover", "cover, depth 12"),
    ("arb_cover", "arb.sby", "cover", "cover, depth 24"),
]


def usable_cpus() -> int:
    """CPUs this process may run on, as nproc counts them for the Makefile's JOBS."""
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 1


def run(proof, build: Path, timeout: int):
    name, sby, task, kind = proof
    prefix = build / name
    command = ["sby", "-f", "--prefix", str(prefix), sby, task]
    start = time.monotonic()
    try:
        done = subprocess.run(command, cwd=HERE, capture_output=True, text=True, timeout=timeout)
    except FileNotFoundError:
        return name, kind, "ERROR (sby not found)", 0.0
    except subprocess.TimeoutExpired:
        return name, kind, f"UNDECIDED (time-out after {timeout} s)", time.monotonic() - start
    seconds = time.monotonic() - start
    log = done.stdout + done.stderr
    (build / f"{name}.log").write_text(log)
    status = re.findall(r"DONE \((\w+), rc=(\d+)\)", log)
    if done.returncode == 0 and status == [("PASS", "0")]:
        return name, kind, "PASS", seconds
    result = status[-1][0] if status else f"ERROR (rc={done.returncode})"
    failed = [where if "_witness_" in name else name
              for name, where in re.findall(r"failed assertion (\S+) at (\S+)", log)]
    failed += re.findall(r"unreached cover statement (\S+)", log)
    if failed:
        result += " (" + ", ".join(sorted(set(failed))[:4]) + ")"
    return name, kind, result, seconds


def main() -> int:
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=usable_cpus(),
                        help="proofs run side by side (default: usable CPUs)")
    parser.add_argument("--timeout", type=int, default=1800,
                        help="seconds before a proof counts as undecided (default: 1800)")
    parser.add_argument("--only", nargs="*", help="run only these proofs")
    args = parser.parse_args()

    proofs = [proof for proof in PROOFS if not args.only or proof[0] in args.only]
    if not proofs:
        print("no proof selected")
        return 1
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda proof: run(proof, build, args.timeout), proofs))

    passed = 0
    for name, kind, result, seconds in results:
        print(f"{name:<26} {result:<10} {seconds:7.1f} s  {kind}")
        passed += result == "PASS"
    print(f"formal: {passed} passed, {len(results) - passed} failed")
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
