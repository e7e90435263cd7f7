#!/usr/bin/env python3
"""Line, branch and cover-point figures of the RTL from merged Verilator coverage."""

import argparse
import re
import sys
from collections import defaultdict
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
EXCLUSIONS = Path(__file__).resolve().parent / "exclusions.tsv"
MINIMUM = 90.0

# Branch points of Verilator and the arms of a case, which it counts as line points
BRANCH_KINDS = ("if", "else", "elsif", "cond_then", "cond_else", "case")
INFO_IGNORED = ("TN", "BRDA", "BRF", "BRH", "LF", "LH", "FNF", "FNH", "FN", "FNDA")
RANGE = re.compile(r"^(\d+)(?:-(\d+))?$")
CONSTRUCT = re.compile(r"^(\d+):(\w+)$")

# A cover property and its label, which may sit on the line above
COVER = re.compile(r"(?:\b(\w+)\s*:\s*)?\bcover\s+property\b")
TESTBENCH_LIST = ROOT / "dv" / "rtl_tb.f"


class ReportError(Exception):
    pass


@dataclass
class FileCoverage:
    # Line to count, the largest of the points on it
    lines: dict = field(default_factory=dict)
    # (line, column, kind) to count, summed over every module variant and build
    branches: dict = field(default_factory=dict)
    # (line, name) to count
    covers: dict = field(default_factory=dict)


@dataclass
class Exclusion:
    path: str
    first: int
    last: int
    kind: str
    reason: str
    row: int
    lines: int = 0
    branches: int = 0

    def takes_line(self, path, line):
        return self.kind is None and path == self.path and self.first <= line <= self.last

    def takes_branch(self, path, line, kind):
        return path == self.path and self.first <= line <= self.last and self.kind in (None, kind)


def relative(path):
    try:
        return Path(path).resolve().relative_to(ROOT).as_posix()
    except ValueError:
        return None


def is_rtl(name):
    return name is not None and name.startswith("rtl/")


def read_data(path):
    """Files of a merged Verilator coverage data file. A point's key names its
    file, line, column, type, module variant, kind, line span and instances."""
    files = defaultdict(FileCoverage)
    text = path.read_text().splitlines()
    if not text or not text[0].startswith("# SystemC::Coverage"):
        raise ReportError(f"{path.name}: not a Verilator coverage data file")
    entry = re.compile(r"^C '(.*)' (\d+)$")
    for number, line in enumerate(text[1:], 2):
        found = entry.match(line)
        if not found:
            raise ReportError(f"{path.name} line {number}: unparsed: {line[:80]!r}")
        key = dict(item.split("\x02", 1) for item in found.group(1).split("\x01") if "\x02" in item)
        try:
            name = relative(key["f"])
            first = int(key["l"])
            column = int(key.get("n", 0))
            kind = key["t"]
            comment = key.get("o", "")
            span = {first}
            for part in key["S"].split(",") if key.get("S") else []:
                low, _, high = part.partition("-")
                span.update(range(int(low), int(high or low) + 1))
        except (KeyError, ValueError) as error:
            raise ReportError(f"{path.name} line {number}: point without a usable {error}") from None
        count = int(found.group(2))
        if name is None:
            continue
        # Cover points count in testbenches too, lines and branches only in the RTL
        if kind == "user":
            place = (first, comment)
            files[name].covers[place] = files[name].covers.get(place, 0) + count
            continue
        if not is_rtl(name):
            continue
        coverage = files[name]
        if kind not in ("line", "branch"):
            raise ReportError(f"{path.name} line {number}: unknown point type {kind!r}")
        for covered in span:
            coverage.lines[covered] = max(coverage.lines.get(covered, 0), count)
        if kind == "branch" or comment == "case":
            if comment not in BRANCH_KINDS:
                raise ReportError(f"{path.name} line {number}: unknown branch kind {comment!r}")
            place = (first, column, comment)
            coverage.branches[place] = coverage.branches.get(place, 0) + count
    return files


def read_info_lines(path):
    """Line numbers of the RTL files in an lcov info file written by verilator_coverage."""
    lines = defaultdict(set)
    current = None
    for number, text in enumerate(path.read_text().splitlines(), 1):
        tag, colon, value = text.partition(":")
        where = f"{path.name} line {number}"
        if text == "end_of_record":
            current = None
        elif not colon:
            raise ReportError(f"{where}: unparsed: {text!r}")
        elif tag in INFO_IGNORED:
            continue
        elif tag == "SF":
            current = relative(value)
        elif tag == "DA" and re.match(r"^\d+,\d+$", value):
            if is_rtl(current):
                lines[current].add(int(value.split(",")[0]))
        else:
            raise ReportError(f"{where}: unparsed: {text!r}")
    return lines


def read_exclusions(path):
    """Rows of file, line range (N or N-M) or construct (N:kind), and reason."""
    rows = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        where = f"{path.name} line {number}"
        if len(fields) != 3 or not all(item.strip() for item in fields):
            raise ReportError(f"{where}: expected a file, a line range or construct and a reason")
        name, place, reason = (item.strip() for item in fields)
        if not (ROOT / name).is_file() or not name.startswith("rtl/"):
            raise ReportError(f"{where}: no RTL file {name}")
        size = len((ROOT / name).read_text().splitlines())
        span = RANGE.match(place)
        construct = CONSTRUCT.match(place)
        if span:
            first, last, kind = int(span.group(1)), int(span.group(2) or span.group(1)), None
        elif construct:
            first = last = int(construct.group(1))
            kind = construct.group(2)
            if kind not in BRANCH_KINDS:
                raise ReportError(f"{where}: unknown branch kind {kind!r}")
        else:
            raise ReportError(f"{where}: unparsed line range or construct {place!r}")
        if not 1 <= first <= last <= size:
            raise ReportError(f"{where}: lines {place} are outside {name} ({size} lines)")
        rows.append(Exclusion(name, first, last, kind, reason, number))
    return rows


def rtl_files():
    """Files of the RTL list with procedural code, which must all have points.
    A file of instances and continuous assignments has none."""
    names = []
    for text in (ROOT / "rtl" / "rl.f").read_text().splitlines():
        text = text.split("#", 1)[0].split("//", 1)[0].strip()
        if text and re.search(r"^\s*(always\w*|function)\b", (ROOT / text).read_text(), re.MULTILINE):
            names.append(text)
    return names


def source_list(path):
    names = []
    for text in path.read_text().splitlines():
        text = text.split("#", 1)[0].split("//", 1)[0].strip()
        if text:
            names.append(text)
    return names


def declared_covers():
    """Cover points written in the RTL and top-level testbench sources, as (file, label) to
    line. Every cover property must carry a label, because the label names its point."""
    declared = {}
    for name in source_list(ROOT / "rtl" / "rl.f") + source_list(TESTBENCH_LIST):
        path = ROOT / name
        if not path.is_file():
            raise ReportError(f"no source file {name}")
        text = path.read_text()
        # Comments out, line breaks kept
        text = re.sub(r"/\*.*?\*/", lambda found: "\n" * found.group(0).count("\n"), text, flags=re.DOTALL)
        text = re.sub(r"//[^\n]*", "", text)
        for found in COVER.finditer(text):
            line = text.count("\n", 0, found.start(0) if not found.group(1) else found.start(1)) + 1
            if not found.group(1):
                raise ReportError(f"{name} line {line}: cover property without a label")
            if (name, found.group(1)) in declared:
                raise ReportError(f"{name} line {line}: cover label {found.group(1)} used twice")
            declared[(name, found.group(1))] = line
    return declared


def cover_counts(files):
    """Cover point counts of parsed coverage data, as (file, label) to count, added over the
    instances and generate iterations of each label."""
    counts = defaultdict(int)
    for name, coverage in files.items():
        for (_, label), count in coverage.covers.items():
            counts[(name, label)] += count
    return counts


def test_covers(folder):
    """Cover point counts of each test's own data file under folder, as test to (file, label)
    to count."""
    return {data.parent.name: cover_counts(read_data(data)) for data in sorted(folder.glob("*/coverage.dat"))}


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def ranges(numbers):
    """Sorted line numbers as compact ranges: 3-5, 9."""
    spans = []
    for number in sorted(numbers):
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ", ".join(str(low) if low == high else f"{low}-{high}" for low, high in spans)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--info", required=True, type=Path, help="merged lcov info file")
    parser.add_argument("--data", required=True, type=Path, help="merged coverage data file")
    parser.add_argument("--exclusions", default=EXCLUSIONS, type=Path)
    parser.add_argument("--minimum", default=MINIMUM, type=float, help="percent for lines and branches")
    parser.add_argument("--uncovered", action="store_true", help="list uncovered lines and branches")
    parser.add_argument("--tests", type=Path, help="folder of per-test folders with coverage.dat, "
                        "to name the tests that hit each cover point")
    args = parser.parse_args()

    try:
        for path in (args.info, args.data, args.exclusions):
            if not path.is_file():
                raise ReportError(f"missing {path}")
        files = read_data(args.data)
        info_lines = read_info_lines(args.info)
        exclusions = read_exclusions(args.exclusions)
        declared = declared_covers()
        per_test = test_covers(args.tests) if args.tests else {}
    except (ReportError, OSError, ValueError) as error:
        print(f"coverage: {error}")
        print("coverage: FAIL")
        return 1

    problems = []
    missing = [name for name in rtl_files() if not files.get(name) or not files[name].lines]
    if missing:
        problems.append("no coverage data for " + " ".join(missing))

    # The info file is written from the same data, so its lines must agree
    for name in sorted(name for name in set(files) | set(info_lines) if is_rtl(name)):
        coverage = files.get(name, FileCoverage())
        expected = set(coverage.lines) | {line for line, _ in coverage.covers}
        if info_lines.get(name, set()) != expected:
            problems.append(f"{name}: the info file and the data disagree on its lines")

    print(f"{'File':44} {'Lines':>11} {'%':>6} {'Branches':>11} {'%':>6}")
    totals = [0, 0, 0, 0]
    gaps = {}
    for name in sorted(files):
        coverage = files[name]
        lines = [line for line in sorted(coverage.lines)
                 if not any(row.takes_line(name, line) for row in exclusions)]
        branches = [key for key in sorted(coverage.branches)
                    if not any(row.takes_branch(name, key[0], key[2]) for row in exclusions)]
        for row in exclusions:
            row.lines += sum(1 for line in coverage.lines if row.takes_line(name, line))
            row.branches += sum(1 for key in coverage.branches if row.takes_branch(name, key[0], key[2]))
        if not lines and not branches:
            continue
        line_hit = sum(1 for line in lines if coverage.lines[line])
        branch_hit = sum(1 for key in branches if coverage.branches[key])
        counts = (line_hit, len(lines), branch_hit, len(branches))
        totals = [total + count for total, count in zip(totals, counts)]
        low = " low" if min(percent(*counts[:2]), percent(*counts[2:])) < args.minimum else ""
        print(f"{name:44} {line_hit:>5}/{len(lines):<5} {percent(*counts[:2]):6.1f} "
              f"{branch_hit:>5}/{len(branches):<5} {percent(*counts[2:]):6.1f}{low}")
        gaps[name] = ([line for line in lines if not coverage.lines[line]],
                      [f"{line}:{kind}" for line, _, kind in branches if not coverage.branches[(line, _, kind)]])
    line_figure = percent(*totals[:2])
    branch_figure = percent(*totals[2:])
    print(f"{'Total':44} {totals[0]:>5}/{totals[1]:<5} {line_figure:6.1f} "
          f"{totals[2]:>5}/{totals[3]:<5} {branch_figure:6.1f}")

    print()
    print(f"Exclusions: {len(exclusions)} rows, {sum(row.lines for row in exclusions)} lines and "
          f"{sum(row.branches for row in exclusions)} branches")
    for row in exclusions:
        place = f"{row.first}" if row.first == row.last else f"{row.first}-{row.last}"
        place += f":{row.kind}" if row.kind else ""
        source = (ROOT / row.path).read_text().splitlines()[row.first - 1].strip()
        print(f"  {row.path} {place} ({source[:60]}): {row.lines} lines, {row.branches} branches. {row.reason}")
        if row.lines + row.branches == 0:
            problems.append(f"exclusion row {row.row} ({row.path} {place}) matches no point")

    # Cover points: every declared one must be in the data and hit. Points of one label are
    # added over their instances and generate iterations.
    print()
    hits = cover_counts(files)
    unknown = sorted(key for key in hits if key not in declared)
    missing_covers = sorted(key for key in declared if key not in hits)
    unhit = sorted(key for key in declared if key in hits and hits[key] == 0)
    print(f"Cover points: {len(declared) - len(missing_covers) - len(unhit)} of {len(declared)} hit")
    for key in sorted(declared, key=lambda item: (item[0], declared[item])):
        count = hits.get(key)
        shown_count = "no data" if count is None else str(count)
        print(f"  {key[0]}:{declared[key]} {key[1]}: {shown_count}")
        if per_test and count:
            by_test = sorted(((tally.get(key, 0), test) for test, tally in per_test.items() if tally.get(key)),
                             reverse=True)
            print("    " + ", ".join(f"{test} {number}" for number, test in by_test))
    for key in unknown:
        print(f"  {key[0]} {key[1]}: {hits[key]} (not declared in the source lists)")
    if not declared:
        problems.append("the RTL and the top-level testbench declare no cover point")
    if missing_covers:
        problems.append(f"{len(missing_covers)} cover points have no data: "
                        + " ".join(label for _, label in missing_covers))
    if unhit:
        problems.append(f"{len(unhit)} cover points never hit: " + " ".join(label for _, label in unhit))

    if args.uncovered:
        print()
        print("Uncovered")
        for name, (lines, branches) in gaps.items():
            if lines or branches:
                print(f"  {name}")
                if lines:
                    print(f"    lines {ranges(lines)}")
                if branches:
                    print(f"    branches {' '.join(branches)}")

    if totals[1] == 0:
        problems.append("no RTL line in the data")
    if line_figure < args.minimum:
        problems.append(f"line coverage {line_figure:.1f}% is under {args.minimum:g}%")
    if branch_figure < args.minimum:
        problems.append(f"branch coverage {branch_figure:.1f}% is under {args.minimum:g}%")
    print()
    for problem in problems:
        print(f"coverage: {problem}")
    print(f"coverage: lines {line_figure:.1f}%, branches {branch_figure:.1f}% "
          f"(minimum {args.minimum:g}%) {'FAIL' if problems else 'PASS'}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
