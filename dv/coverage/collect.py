#!/usr/bin/env python3
"""Line, branch and cover-point coverage of each block over the whole test list on Verilator."""
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv"))

from testlist import TESTS  # noqa: E402

TARGET = 90.0
# Each block's file list and test groups. A block counts every source of its file
# list, shared leaves included, and only the runs of its own groups.
BLOCKS = {"engine": ("rtl/rjec.f", ("unit", "top")),
          "cone": ("rtl/cone/rjec_cone.f", ("cone_unit", "cone_top")),
          "puw": ("rtl/puw/rjec_puw.f", ("puw_unit", "puw_top")),
          "tag": ("rtl/tag/rjec_tag.f", ("tag_unit", "tag_top")),
          "menu": ("rtl/menu/rjec_menu.f", ("menu_unit", "menu_top"))}
RECORD = re.compile(r"C '(?P<keys>[^']*)' (?P<count>\d+)")
SUMMARY = re.compile(r"\s+(?P<kind>\w+)\s*:\s*[\d.]+%\s*\(\s*(?P<hit>\d+)/\s*(?P<total>\d+)\)")
ANNOTATION = re.compile(r"\s+lines with all attached points covered\s*:\s*[\d.]+%\s*"
                        r"\(\s*(?P<hit>\d+)/\s*(?P<total>\d+)\)")
COVER = re.compile(r"`RJEC_COVER\(")
LOGIC = re.compile(r"^\s*(always\w*|initial)\b", re.M)


class CoverageError(Exception):
    pass


def verilator_coverage(*arguments):
    proc = subprocess.run(["verilator_coverage", *map(str, arguments)], cwd=ROOT,
                          capture_output=True, text=True)
    if proc.returncode != 0:
        raise CoverageError(f"verilator_coverage {arguments[0]} exited {proc.returncode}: "
                            f"{proc.stderr.strip()}")
    return proc.stdout


def read_exclusions():
    """Excluded line ranges by file. Each row's text must still be on its first line."""
    excluded = {}
    with open(HERE / "exclusions.csv", newline="") as table:
        for row in csv.DictReader(table):
            lines = (ROOT / row["file"]).read_text().splitlines()
            match = re.fullmatch(r"(\d+)(?:-(\d+))?|all", row["lines"])
            if not match:
                raise CoverageError(f"exclusions.csv: lines {row['lines']!r} is not N, N-M or all")
            first, last = (int(match[1]), int(match[2] or match[1])) if match[1] else (1, len(lines))
            if last > len(lines) or row["text"] not in lines[first - 1]:
                raise CoverageError(f"exclusions.csv: line {first} of {row['file']} no longer "
                                    f"holds {row['text']!r}")
            excluded.setdefault(row["file"], set()).update(range(first, last + 1))
    return excluded


def fold(merged, directory, sources, excluded):
    """Writes the line and branch points and the cover points of one block's sources outside
    the exclusions. The hierarchy is dropped, so that verilator_coverage folds every build and
    instance of a source line into one point when it reads them."""
    records = merged.read_text().splitlines()
    if not records or not records[0].startswith("# SystemC::Coverage-"):
        raise CoverageError(f"{merged} is not a coverage data file")
    kept = {kind: [records[0]] for kind in ("counted", "covers")}
    for number, text in enumerate(records[1:], 2):
        match = RECORD.fullmatch(text)
        if not match:
            raise CoverageError(f"{merged}:{number}: unreadable record")
        keys = dict(item.split("\x02", 1) for item in match["keys"].split("\x01")[1:])
        path = Path(os.path.relpath(keys["f"], ROOT)).as_posix()
        if path not in sources or int(keys["l"]) in excluded.get(path, ()):
            continue
        stem = Path(path).stem
        keys.update(page=f"v_{keys['t']}/{stem}", h=stem)
        kept["covers" if keys["t"] == "user" else "counted"].append(
            "C '" + "".join(f"\x01{key}\x02{value}" for key, value in keys.items())
            + f"' {match['count']}")
    for kind, lines in kept.items():
        (directory / f"{kind}.dat").write_text("\n".join(lines) + "\n")


def figure(pattern, output, what):
    for text in output.splitlines():
        match = pattern.fullmatch(text)
        if match and (pattern is ANNOTATION or match["kind"] == what):
            return int(match["hit"]), int(match["total"])
    raise CoverageError(f"no {what} figure in the output of verilator_coverage")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "coverage" / "runs"))
    parser.add_argument("--out", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("--no-run", action="store_true", help="take the data already in --build")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count())
    args = parser.parse_args()
    build = Path(args.build).resolve()
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)

    # TESTS
    if not args.no_run:
        tests = subprocess.run([sys.executable, str(ROOT / "dv" / "run_tests.py"), "--sim",
                                "verilator", "--coverage", "--build", str(build), "-j",
                                str(args.jobs)], cwd=ROOT)
        if tests.returncode != 0:
            raise CoverageError("a test failed, so its coverage is incomplete")
    data = [build / test["name"] / "coverage.dat" for test in TESTS]
    missing = [str(path) for path in data if not path.exists()]
    if missing:
        raise CoverageError(f"no coverage data in {', '.join(missing)}")
    groups = {group for _, block_groups in BLOCKS.values() for group in block_groups}
    stray = sorted({test["group"] for test in TESTS} - groups)
    if stray:
        raise CoverageError(f"test groups {', '.join(stray)} belong to no block")
    listed = {name for block in BLOCKS for name in block_sources(block)}
    unlisted = sorted({path.relative_to(ROOT).as_posix() for path in ROOT.glob("rtl/**/*.sv")}
                      - listed)
    if unlisted:
        raise CoverageError(f"{', '.join(unlisted)} in no block's file list")

    # MERGE, EXCLUDE AND CHECK PER BLOCK
    excluded = read_exclusions()
    checks = []
    for block, (_, block_groups) in BLOCKS.items():
        directory = out / block
        directory.mkdir(exist_ok=True)
        merged = directory / "merged.dat"
        verilator_coverage("--write", merged, *[path for path, test in zip(data, TESTS)
                                                if test["group"] in block_groups])
        fold(merged, directory, block_sources(block), excluded)
        checks += block_checks(block, directory, excluded)
    passed = 0
    for name, (hit, total), ok in checks:
        passed += ok
        print(f"check {name:<20} {hit:4d} of {total:<4d} {100.0 * hit / max(total, 1):5.1f}%  "
              f"{'pass' if ok else 'FAIL'}")
    print(f"annotated sources in {out}/*/annotated, target {TARGET:.0f}% of lines and branches")
    print(f"coverage: {passed} passed, {len(checks) - passed} failed")
    return 0 if passed == len(checks) else 1


def block_sources(block):
    """Paths of the sources in one block's file list, relative to the root."""
    filelist = ROOT / BLOCKS[block][0]
    names = []
    for number, line in enumerate(filelist.read_text().splitlines(), 1):
        line = line.strip()
        if line.endswith(".sv"):
            names.append((filelist.parent / line).resolve().relative_to(ROOT).as_posix())
        elif line and not line.startswith(("+incdir+", "//")):
            raise CoverageError(f"{filelist}:{number}: unreadable line {line!r}")
    return sorted(names)


def block_checks(block, directory, excluded):
    """Annotates one block's points and returns its three checks."""
    annotated, cover_annotated = directory / "annotated", directory / "covers"
    for stale in (annotated, cover_annotated):
        shutil.rmtree(stale, ignore_errors=True)
    report = verilator_coverage("--annotate", annotated, "--annotate-all", "--annotate-min", "1",
                                directory / "counted.dat")
    cover_report = verilator_coverage("--annotate", cover_annotated, "--annotate-min", "1",
                                      directory / "covers.dat")

    # FILES AND COVER POINTS
    sources = {name: (ROOT / name).read_text() for name in block_sources(block)}
    if not sources:
        raise CoverageError(f"no sources for {block}")
    for name, text in sources.items():
        wholly_excluded = len(excluded.get(name, ())) >= len(text.splitlines())
        if LOGIC.search(text) and not wholly_excluded and not (annotated / Path(name).name).exists():
            raise CoverageError(f"{name} holds procedural code but no run covered it")
    cover_count = sum(1 for name, text in sources.items()
                      for number, line in enumerate(text.splitlines(), 1)
                      if COVER.search(line) and number not in excluded.get(name, ()))

    # FIGURES
    lines = figure(ANNOTATION, report, "annotated line")
    branches = figure(SUMMARY, report, "branch")
    cover_points = figure(SUMMARY, cover_report, "user")
    if cover_points[1] != cover_count:
        raise CoverageError(f"{block}: {cover_points[1]} cover points in the data, {cover_count} "
                            f"in the RTL")
    for kind, where in (("missed", annotated), ("missed cover", cover_annotated)):
        for path in sorted(where.glob("*.sv")):
            # The annotated copy starts with one line of its own.
            for number, text in enumerate(path.read_text().splitlines()[1:], 1):
                if text.startswith("%"):
                    print(f"{kind}  {block}/{path.name}:{number}  {text[7:].strip()}")
    return [
        (f"{block} lines", lines, 100.0 * lines[0] / max(lines[1], 1) >= TARGET),
        (f"{block} branches", branches, 100.0 * branches[0] / max(branches[1], 1) >= TARGET),
        (f"{block} cover points", cover_points, cover_points[0] == cover_points[1] > 0),
    ]


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, OSError, KeyError) as error:
        print(f"coverage: {error}")
        print("coverage: 0 passed, 1 failed")
        sys.exit(1)
