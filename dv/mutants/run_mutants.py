#!/usr/bin/env python3
"""Plants each mutant of the table in a copy of the RTL and runs the test that should catch it."""
import argparse
import concurrent.futures
import csv
import os
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent


def read_csv(path):
    if not path.exists():
        return []
    with open(path, newline="") as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


def plant(row, work):
    copy = work / "rtl"
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT / "rtl", copy)
    target = copy / Path(row["file"]).relative_to("rtl")
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # A line that moved is found again by its text, if that text is unique.
        places = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(places) != 1:
            return None
        number = places[0]
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    # A shared leaf in rtl/ is planted for the block whose unit names the row.
    return copy / ("cone/rjec_cone.f" if row["unit"].startswith("cone_") else "rjec.f")


def run(row, build, sim):
    work = build / f"m{int(row['id']):02d}"
    work.mkdir(parents=True, exist_ok=True)
    filelist = plant(row, work)
    if filelist is None:
        return row, "line gone", ""
    cmd = [sys.executable, str(ROOT / "dv" / "run_tests.py"), *(["--sim", sim] if sim else []),
           "-j", "1", "--only", row["test"], "--filelist", str(filelist), "--build", str(work / "run")]
    try:
        proc = subprocess.run(cmd, capture_output=True, text=True, timeout=1200, cwd=ROOT)
    except subprocess.TimeoutExpired:
        return row, "time-out", ""
    (work / "run.log").write_text(proc.stdout + proc.stderr)
    if proc.returncode == 0:
        return row, "survived", ""
    results = work / "run" / row["test"] / "results.xml"
    if not results.exists():
        return row, "no build", proc.stdout.strip().splitlines()[-2:]
    reasons = [line.strip() for line in proc.stdout.splitlines() if line.startswith("        ")]
    return row, "killed", reasons[:1]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", help="passed to run_tests.py, which defaults to SIM")
    parser.add_argument("--unit", action="append", help="only these units")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    args = parser.parse_args()

    rows = [r for r in read_csv(HERE / "mutants.csv") if not args.unit or r["unit"] in args.unit]
    waived = {r["id"]: r["reason"] for r in read_csv(HERE / "waivers.csv")}
    if not rows:
        print("no mutant selected")
        print("mutants: 0 passed, 1 failed")
        return 1
    build = Path(args.build).resolve()
    killed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda r: run(r, build, args.sim), rows))
    for row, outcome, detail in sorted(results, key=lambda item: int(item[0]["id"])):
        note = ""
        if outcome == "killed":
            killed += 1
        elif outcome == "survived" and row["id"] in waived:
            note = f"waived: {waived[row['id']]}"
            killed += 1
        else:
            failed += 1
        print(f"m{int(row['id']):02d} {row['unit']:<10} {row['kind']:<7} {outcome:<9} "
              f"{row['file']}:{row['line']} {note}")
        if outcome != "killed" and detail:
            print(f"      {detail}")
    print(f"mutants: {killed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
