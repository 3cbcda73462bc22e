#!/usr/bin/env python3
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time
from collections import defaultdict
from dataclasses import dataclass
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"
sys.path.insert(0, str(ROOT / "dv"))

from run_tests import judge  # noqa: E402
from testlist import TESTS  # noqa: E402

TARGET = 90.0
EXCLUSIONS = Path(__file__).resolve().parent / "exclusions.csv"
EXCLUSION_COLUMNS = ["file", "lines", "text", "reason"]
SYNTHESIS_REASON = ("checker logic under `ifndef SYNTHESIS feeds only assertions "
                    "and is not in the netlist")
COUNTED_KINDS = ("line", "branch")

RECORD = re.compile(r"C '(?P<keys>[^']*)' (?P<count>\d+)")
TALLY = re.compile(r"\s+(?P<kind>\w+)\s*:\s*[\d.]+%\s*\(\s*(?P<hit>\d+)/\s*(?P<total>\d+)\)")
ANNOTATION_TALLY = re.compile(r"\s+lines with all attached points covered\s*:\s*[\d.]+%\s*"
                              r"\(\s*(?P<hit>\d+)/\s*(?P<total>\d+)\)")
DIRECTIVE = re.compile(r"\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)")
PROCEDURAL = re.compile(r"^\s*(always|always_ff|always_comb|always_latch|initial|final)\b")
SPAN = re.compile(r"(\d+(-\d+)?(,\d+(-\d+)?)*)?")
COVER_MACRO = re.compile(r"`RJEC_COVER\s*\(\s*(\w+)")
COVER_PROPERTY = re.compile(r"\b(\w+)\s*:\s*cover\s+property\b")


@dataclass(frozen=True)
class Point:
    path: str        # absolute, as recorded by the model
    line: int
    column: str
    kind: str        # line, branch or user
    comment: str     # block, if, else, case, cond_then, ... or the cover name
    span: str        # source lines of the point, e.g. 137-139


def relative(path):
    try:
        return Path(path).resolve().relative_to(ROOT).as_posix()
    except ValueError:
        return None


def shown(path):
    return relative(path) or str(path)


def span_lines(point):
    lines = {point.line}
    for part in filter(None, point.span.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


# RUNS
def select(groups, names):
    return [t for t in TESTS
            if (not groups or t["group"] in groups) and (not names or t["name"] in names)]


def run_tests(entries, build_root, jobs, groups, names):
    for entry in entries:
        (build_root / entry["name"] / "coverage.dat").unlink(missing_ok=True)
    command = [sys.executable, str(ROOT / "dv" / "run_tests.py"), "--sim", "verilator",
               "--coverage", "--build", str(build_root), "-j", str(jobs)]
    for group in groups or []:
        command += ["--group", group]
    for name in names or []:
        command += ["--only", name]
    verdicts = {}
    with subprocess.Popen(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                          text=True) as proc:
        for text in proc.stdout:
            sys.stdout.write(text)
            match = re.match(r"(PASS|FAIL)\s+(\S+)", text)
            if match:
                verdicts[match[2]] = match[1]
    return verdicts


def gather(entries, build_root, verdicts, problems):
    data_files = []
    for entry in entries:
        run_dir = build_root / entry["name"]
        data = run_dir / "coverage.dat"
        results = run_dir / "results.xml"
        _, failed, _, reasons = judge(run_dir, "verilator")
        if verdicts.get(entry["name"]) == "FAIL" and not failed:
            failed, reasons = 1, ["runner reported a failure"]
        if failed:
            problems.append(f"run {entry['name']} failed, its data is not merged: "
                            f"{'; '.join(reasons)}")
        elif not data.exists():
            problems.append(f"run {entry['name']} passed but left no {shown(data)}")
        elif data.stat().st_mtime < results.stat().st_mtime:
            problems.append(f"{shown(data)} is older than the results of its run")
        else:
            data_files.append(data)
    return data_files


# VERILATOR_COVERAGE
def tool(arguments, problems):
    try:
        proc = subprocess.run(["verilator_coverage", *map(str, arguments)], cwd=ROOT,
                              capture_output=True, text=True)
    except OSError as error:
        problems.append(f"verilator_coverage cannot run: {error}")
        return None
    if proc.returncode != 0:
        problems.append(f"verilator_coverage {' '.join(map(str, arguments[:2]))} exited "
                        f"{proc.returncode}: {proc.stderr.strip() or proc.stdout.strip()}")
        return None
    return proc.stdout


def tool_tallies(output, problems, what):
    tallies = {}
    for text in output.splitlines():
        match = TALLY.fullmatch(text)
        if match:
            tallies[match["kind"]] = (int(match["hit"]), int(match["total"]))
    if not tallies:
        problems.append(f"no coverage summary in the output of verilator_coverage for {what}")
    return tallies


def read_points(path, problems):
    records = defaultdict(int)
    with open(path, encoding="utf-8", errors="replace") as data:
        header = data.readline()
        if not header.startswith("# SystemC::Coverage-"):
            problems.append(f"{path}: not a coverage data file")
            return records
        for number, text in enumerate(data, 2):
            match = RECORD.fullmatch(text.rstrip("\n"))
            keys = {}
            if match:
                for item in match["keys"].split("\x01")[1:]:
                    name, separator, value = item.partition("\x02")
                    if not separator:
                        match = None
                        break
                    keys[name] = value
            if (not match or not {"f", "l", "t", "o"} <= keys.keys() or not keys["l"].isdigit()
                    or not SPAN.fullmatch(keys.get("S", ""))):
                problems.append(f"{path}:{number}: unreadable record")
                continue
            point = Point(keys["f"], int(keys["l"]), keys.get("n", ""), keys["t"], keys["o"],
                          keys.get("S", ""))
            records[(match["keys"], point)] += int(match["count"])
    return records


def check_parse(records, tallies, problems):
    mine = defaultdict(lambda: [0, 0])
    for (_, point), count in records.items():
        mine[point.kind][0] += count > 0
        mine[point.kind][1] += 1
    for kind in set(mine) | {k for k, (_, total) in tallies.items() if total}:
        if tuple(mine.get(kind, (0, 0))) != tallies.get(kind, (0, 0)):
            problems.append(f"{kind} points read {tuple(mine.get(kind, (0, 0)))} "
                            f"differ from verilator_coverage {tallies.get(kind)}")


def write_points(path, counts):
    with open(path, "w", encoding="utf-8") as out:
        out.write("# SystemC::Coverage-3\n")
        for point in sorted(counts, key=lambda p: (p.path, p.line, p.column)):
            module = Path(point.path).stem
            hier = f"{module}.{point.comment}" if point.kind == "user" else module
            keys = [("f", point.path), ("l", point.line), ("n", point.column), ("t", point.kind),
                    ("page", f"v_{point.kind}/{module}"), ("o", point.comment)]
            if point.span:
                keys.append(("S", point.span))
            keys.append(("h", hier))
            text = "".join(f"\x01{name}\x02{value}" for name, value in keys)
            out.write(f"C '{text}' {counts[point]}\n")


# EXCLUSIONS
def simulation_only_lines(path, problems):
    lines = set()
    stack = []                 # guards SYNTHESIS, first branch simulation only, current branch
    for number, text in enumerate(path.read_text().splitlines(), 1):
        directive = DIRECTIVE.match(text)
        if directive:
            word, name = directive.groups()
            if word in ("ifdef", "ifndef"):
                guard = name == "SYNTHESIS"
                stack.append([guard, guard and word == "ifndef", guard and word == "ifndef"])
            elif not stack:
                problems.append(f"{relative(path)}:{number}: `{word} without `ifdef")
                continue
            elif word == "endif":
                if any(entry[2] for entry in stack):
                    lines.add(number)
                stack.pop()
                continue
            elif stack[-1][0]:
                stack[-1][2] = not stack[-1][1]
        if any(entry[2] for entry in stack):
            lines.add(number)
    if stack:
        problems.append(f"{relative(path)}: `ifdef without `endif")
    return lines


def read_exclusions(problems):
    rows = []
    if not EXCLUSIONS.exists():
        problems.append(f"{EXCLUSIONS.relative_to(ROOT)} is missing")
        return rows
    with open(EXCLUSIONS, newline="", encoding="utf-8") as table:
        reader = csv.reader(table)
        header = next(reader, None)
        if header != EXCLUSION_COLUMNS:
            problems.append(f"{EXCLUSIONS.name}: header must be {','.join(EXCLUSION_COLUMNS)}")
            return rows
        for row in reader:
            where = f"{EXCLUSIONS.name}:{reader.line_num}"
            if not row:
                continue
            if len(row) != len(EXCLUSION_COLUMNS):
                problems.append(f"{where}: expected {len(EXCLUSION_COLUMNS)} columns")
                continue
            file, lines, text, reason = (cell.strip() for cell in row)
            source = ROOT / file
            if not file.startswith("rtl/") or not source.is_file():
                problems.append(f"{where}: no RTL file {file}")
                continue
            if not reason:
                problems.append(f"{where}: no reason given")
                continue
            length = len(source.read_text().splitlines())
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", lines)
            if lines == "all":
                first, last = 1, length
            elif match:
                first, last = int(match[1]), int(match[2] or match[1])
            else:
                problems.append(f"{where}: lines must be N, N-M or all, not {lines!r}")
                continue
            if not 1 <= first <= last <= length:
                problems.append(f"{where}: lines {lines} outside {file}")
                continue
            # The text must still be on the first line, so a row does not drift onto other code.
            anchor = source.read_text().splitlines()[first - 1]
            if not text or text not in anchor:
                problems.append(f"{where}: line {first} of {file} no longer contains {text!r}")
                continue
            rows.append({"file": file, "lines": lines, "first": first, "last": last,
                         "reason": reason, "where": where, "points": 0, "hit": 0})
    return rows


def cover_points_in_rtl():
    names = set()
    for source in sorted(RTL.glob("*.sv")):
        for text in source.read_text().splitlines():
            code = text.split("//")[0]
            for pattern in (COVER_MACRO, COVER_PROPERTY):
                for match in pattern.finditer(code):
                    names.add((relative(source), match[1]))
    return names


# REPORT
def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def cell(hit, total):
    return f"{hit:5d}/{total:<5d} {percent(hit, total):5.1f}%" if total else f"{'-':>19}"


def merge(data_files, out, problems):
    # The merge skips records it cannot read without a word, so every run is read here
    # as well and the sums are compared.
    expected = defaultdict(int)
    for data in data_files:
        for key, count in read_points(data, problems).items():
            expected[key] += count
    merged = out / "merged.dat"
    merged.unlink(missing_ok=True)
    if not data_files or tool(["--write", merged, *data_files], problems) is None:
        return {}
    records = read_points(merged, problems)
    if records != expected:
        problems.append(f"{shown(merged)} holds {len(records)} points and the runs {len(expected)}, "
                        f"or their counts differ")
    summary = tool(["--report", "summary", merged], problems)
    if summary is not None:
        check_parse(records, tool_tallies(summary, problems, "the merged runs"), problems)
    return records


def fold(records):
    # Points of one source position are folded over every build and instance, so a
    # line counts as covered when any parameterization of its module executed it.
    folded = defaultdict(int)
    outside = 0
    for (_, point), count in records.items():
        path = relative(point.path)
        if path is None or not re.fullmatch(r"rtl/[^/]+\.sv", path):
            outside += 1
            continue
        folded[Point(str(ROOT / path), point.line, point.column, point.kind, point.comment,
                     point.span)] += count
    if outside:
        print(f"note: {outside} points outside rtl/*.sv are not counted")
    return folded


def exclude(folded, simulation_only, rows, problems):
    reasons = {}
    synthesis_points = defaultdict(lambda: [0, 0])
    for point in folded:
        path = relative(point.path)
        if point.kind != "user" and point.line in simulation_only[path]:
            synthesis_points[path][0] += folded[point] > 0
            synthesis_points[path][1] += 1
            reasons[point] = SYNTHESIS_REASON
            continue
        for row in rows:
            if row["file"] == path and row["first"] <= point.line <= row["last"]:
                row["points"] += 1
                row["hit"] += folded[point] > 0
                reasons.setdefault(point, row["reason"])
    for row in rows:
        if row["points"] == 0:
            problems.append(f"{row['where']}: exclusion of {row['file']} lines {row['lines']} "
                            f"matches no coverage point")
    return reasons, synthesis_points


def check_elaborated(folded, sources, simulation_only, problems):
    seen = {relative(point.path) for point in folded}
    for source in sources:
        path = relative(source)
        procedural = any(PROCEDURAL.match(text)
                         for number, text in enumerate(source.read_text().splitlines(), 1)
                         if number not in simulation_only[path])
        if procedural and path not in seen:
            problems.append(f"{path} has procedural code but no run elaborated it")


def tally(counted):
    # Same rule as the annotation: a line is covered when every point attached to it was hit.
    attached = defaultdict(list)
    for point, count in counted.items():
        for number in span_lines(point):
            attached[(relative(point.path), number)].append(count)
    figures = defaultdict(lambda: [0, 0, 0, 0])     # lines hit, lines, branches hit, branches
    missed_lines, missed_branches = [], []
    for (path, number), values in sorted(attached.items()):
        figures[path][1] += 1
        if min(values) > 0:
            figures[path][0] += 1
        else:
            missed_lines.append((path, number))
    for point in sorted(counted, key=lambda p: (p.path, p.line, p.column)):
        if point.kind == "branch":
            path = relative(point.path)
            figures[path][3] += 1
            if counted[point] > 0:
                figures[path][2] += 1
            else:
                missed_branches.append(point)
    return figures, missed_lines, missed_branches


def totals(figures):
    return [sum(values[k] for values in figures.values()) for k in range(4)]


def annotate(counted, figures, out, problems):
    counted_dat = out / "counted.dat"
    annotated = out / "annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    write_points(counted_dat, counted)
    if not counted:
        return
    output = tool(["--annotate", annotated, "--annotate-all", "--annotate-min", "1", counted_dat],
                  problems)
    if output is not None:
        line_hit, line_total, branch_hit, branch_total = totals(figures)
        match = ANNOTATION_TALLY.search(output)
        if not match or (int(match["hit"]), int(match["total"])) != (line_hit, line_total):
            problems.append(f"line figures {line_hit}/{line_total} differ from the annotation "
                            f"of verilator_coverage")
        branch = tool_tallies(output, problems, "the counted points").get("branch", (0, 0))
        if branch != (branch_hit, branch_total):
            problems.append(f"branch figures {branch_hit}/{branch_total} differ from "
                            f"verilator_coverage {branch[0]}/{branch[1]}")
    tool(["--write-info", out / "coverage.info", counted_dat], problems)


def cover_points(folded, reasons, problems):
    hits = defaultdict(int)
    where = {}
    for point, count in folded.items():
        if point.kind == "user":
            key = (relative(point.path), point.comment)
            hits[key] += count
            where[key] = point
    for key in sorted(cover_points_in_rtl() - hits.keys()):
        problems.append(f"cover point {key[1]} in {key[0]} is not in the coverage data")
    return [(key, where[key], hits[key], reasons.get(where[key])) for key in sorted(hits)]


def source_line(path, number):
    return (ROOT / path).read_text().splitlines()[number - 1].strip()


def print_report(sources, figures, reasons, synthesis_points, rows, covers, missed_lines,
                 missed_branches, problems):
    excluded = defaultdict(int)
    for point in reasons:
        excluded[relative(point.path)] += 1
    print(f"\n{'file':<28} {'lines':>19}   {'branches':>19}   excluded")
    for source in sources:
        path = relative(source)
        hit, total, branch_hit, branches = figures.get(path, [0, 0, 0, 0])
        print(f"{path:<28} {cell(hit, total)}   {cell(branch_hit, branches)}   {excluded[path]:8d}")
    hit, total, branch_hit, branches = totals(figures)
    print(f"{'total':<28} {cell(hit, total)}   {cell(branch_hit, branches)}   {len(reasons):8d}")

    print("\nexcluded points (hit/points)")
    for path, (hit, number) in sorted(synthesis_points.items()):
        print(f"  {path:<30} {hit:5d}/{number:<5d} {SYNTHESIS_REASON}")
    for row in rows:
        print(f"  {row['file'] + ' ' + row['lines']:<30} {row['hit']:5d}/{row['points']:<5d} {row['reason']}")

    print("\ncover points")
    for (path, name), point, hits, reason in covers:
        verdict = f"excluded: {reason}" if reason else ("hit" if hits else "never hit")
        print(f"  {path + ':' + str(point.line):<26} {name:<28} {hits:10d}  {verdict}")

    print("\nmissed lines")
    for path, number in missed_lines:
        print(f"  {path + ':' + str(number):<26} {source_line(path, number)}")
    print("\nmissed branches")
    for point in missed_branches:
        path = relative(point.path)
        print(f"  {path + ':' + str(point.line):<26} {point.comment:<9} {source_line(path, point.line)}")

    if problems:
        print("\nproblems")
        for problem in problems:
            print(f"  {problem}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--group", action="append", help="unit, top, ... (default all)")
    parser.add_argument("--only", action="append", help="run entries with these names")
    parser.add_argument("--no-run", action="store_true", help="take the results already in --build")
    parser.add_argument("--build", default=str(ROOT / "build" / "coverage" / "runs"))
    parser.add_argument("--out", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count())
    args = parser.parse_args()

    start = time.time()
    problems = []
    build_root = Path(args.build).resolve()
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    entries = select(args.group, args.only)
    if not entries:
        problems.append("no test selected")

    # RUN AND MERGE
    verdicts = {}
    if entries and not args.no_run:
        verdicts = run_tests(entries, build_root, args.jobs, args.group, args.only)
    run_seconds = time.time() - start
    data_files = gather(entries, build_root, verdicts, problems)
    print(f"runs: {len(data_files)} merged of {len(entries)} selected")
    folded = fold(merge(data_files, out, problems))

    # EXCLUSIONS
    sources = sorted(RTL.glob("*.sv"))
    simulation_only = {relative(s): simulation_only_lines(s, problems) for s in sources}
    rows = read_exclusions(problems)
    reasons, synthesis_points = exclude(folded, simulation_only, rows, problems)
    check_elaborated(folded, sources, simulation_only, problems)

    # FIGURES
    counted = {p: c for p, c in folded.items() if p.kind in COUNTED_KINDS and p not in reasons}
    figures, missed_lines, missed_branches = tally(counted)
    annotate(counted, figures, out, problems)
    covers = cover_points(folded, reasons, problems)
    print_report(sources, figures, reasons, synthesis_points, rows, covers, missed_lines,
                 missed_branches, problems)

    # CHECKS
    # A problem leaves the figures incomplete, so every check fails with it.
    line_hit, line_total, branch_hit, branch_total = totals(figures)
    unhit = sum(1 for _, _, hits, reason in covers if hits == 0 and not reason)
    checks = [
        ("lines", percent(line_hit, line_total) >= TARGET,
         f"{percent(line_hit, line_total):.1f}% of {line_total}, target {TARGET:.0f}%"),
        ("branches", percent(branch_hit, branch_total) >= TARGET,
         f"{percent(branch_hit, branch_total):.1f}% of {branch_total}, target {TARGET:.0f}%"),
        ("cover points", bool(covers) and unhit == 0,
         f"{len(covers) - unhit} of {len(covers)} hit or excluded"),
    ]
    print()
    passed = 0
    for name, ok, figure in checks:
        ok = ok and not problems
        passed += ok
        print(f"check {name:<13} {figure:<34} {'pass' if ok else 'FAIL'}")
    print(f"annotated sources in {out / 'annotated'}")
    print(f"time: {run_seconds:.0f} s running tests, {time.time() - start - run_seconds:.0f} s collecting")
    print(f"coverage: {passed} passed, {len(checks) - passed} failed")
    return 0 if passed == len(checks) else 1


if __name__ == "__main__":
    sys.exit(main())
