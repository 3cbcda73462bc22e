#!/usr/bin/env python3
"""Plants each mutant of the table in a copy of the RTL and runs the test that should catch it, or eqy."""
import argparse
import collections
import concurrent.futures
import csv
import os
import shutil
import string
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv"))

from run_tests import default_simulator  # noqa: E402

# File list of each block in rtl/, by the prefix of the row's unit
FILELISTS = {"cone_": "cone/rjec_cone.f", "puw_": "puw/rjec_puw.f", "tag_": "tag/rjec_tag.f",
             "menu_": "menu/rjec_menu.f"}


# EQY JOB
# The RTL against the planted copy, both without the assertions. Only ports,
# register outputs and black-box pins keep their names, so eqy matches only
# those and proves one clock step between them, for which a depth of 1 is
# enough. Nets that differ only in an array or generate index go together.
# A planted index past an array's end is left a warning, as the simulators do.
DESIGN = r"""read_slang -D SYNTHESIS -Wno-error=index-oob --no-implicit-memories --top $module -F $filelist$black_boxes
prep -top $module
memory_map -rom-only
select -set state t:$$*ff* %x:+[Q]
select -set boxes c:* t:$$* %d %x
rename -hide w:* i:* %d o:* %d @state %d @boxes %d
"""
EQY_JOB = string.Template("[gold]\n" + DESIGN.replace("$filelist", "$gold") + "\n[gate]\n"
                          + DESIGN.replace("$filelist", "$gate") + r"""
[collect *]
join *
group /^(\w+)\[0\](.*)$$/ /^\1\[\d+\]\2$$/

[strategy smt]
use sby
engine smtbmc bitwuzla
depth 1
timeout 300
""")


def read_csv(path):
    if not path.exists():
        return []
    with open(path, newline="") as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


def block_of(unit):
    return next((prefix for prefix in FILELISTS if unit.startswith(prefix)), "engine")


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
    return copy / FILELISTS.get(block_of(row["unit"]), "rjec.f")


def prove(row, proof, work, filelist):
    if shutil.which("eqy") is None:
        return row, "no eqy", ""
    gold = ROOT / "rtl" / filelist.relative_to(work / "rtl")
    black_boxes = "".join(f" --blackboxed-module {name}" for name in proof["black_boxes"].split())
    job = work / f"m{int(row['id']):02d}.eqy"
    job.write_text(EQY_JOB.substitute(module=proof["module"], black_boxes=black_boxes,
                                      gold=gold, gate=filelist))
    cmd = ["eqy", "-f", "-j", str(os.cpu_count()), "-d", str(work / "eqy"), str(job)]
    try:
        proc = subprocess.run(cmd, capture_output=True, text=True, timeout=900, cwd=work)
    except subprocess.TimeoutExpired:
        return row, "time-out", ""
    (work / "eqy.log").write_text(proc.stdout + proc.stderr)
    if proc.returncode == 0 and (work / "eqy" / "PASS").exists():
        shutil.rmtree(work / "eqy")
        return row, "proved", ""
    lines = (proc.stdout + proc.stderr).strip().splitlines()
    return row, "unproved", lines[-1:] if lines else ""


def run(row, build, sim, proofs):
    work = build / f"m{int(row['id']):02d}"
    work.mkdir(parents=True, exist_ok=True)
    filelist = plant(row, work)
    if filelist is None:
        return row, "line gone", ""
    if row["id"] in proofs:
        return prove(row, proofs[row["id"]], work, filelist)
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


def start_order(rows, sim, proofs):
    """Proofs first, then the rows whose test took the most CPU time in the last make test.
    A row whose test has no recorded time may be long, so it comes before the timed ones."""
    def seconds(row):
        record = ROOT / "build" / f"test-{sim}" / row["test"] / "times.txt"
        try:
            return float(dict(line.split() for line in record.read_text().splitlines())["cpu"])
        except (OSError, KeyError, ValueError):
            return float("inf")
    return sorted(rows, key=lambda row: (row["id"] not in proofs, -seconds(row)))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", help="passed to run_tests.py, which defaults to SIM")
    parser.add_argument("--unit", action="append", help="only these units")
    parser.add_argument("--id", action="append", help="only these rows")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    args = parser.parse_args()

    rows = [r for r in read_csv(HERE / "mutants.csv")
            if (not args.unit or r["unit"] in args.unit) and (not args.id or r["id"] in args.id)]
    waived = {r["id"]: r["reason"] for r in read_csv(HERE / "waivers.csv")}
    proofs = {r["id"]: r for r in read_csv(HERE / "equivalent.csv")}
    if not rows:
        print("no mutant selected")
        print("mutants: 0 passed, 1 failed")
        return 1
    # At most two waivers in each block
    units = {r["id"]: r["unit"] for r in read_csv(HERE / "mutants.csv")}
    blocks = collections.Counter(block_of(units.get(number, "")) for number in waived)
    over = [block for block, count in blocks.items() if count > 2]
    if over:
        print(f"more than two waivers in block {', '.join(over)}")
        print("mutants: 0 passed, 1 failed")
        return 1

    build = Path(args.build).resolve()
    tally = collections.Counter()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda r: run(r, build, args.sim, proofs),
                                start_order(rows, args.sim or default_simulator(), proofs)))
    for row, outcome, detail in sorted(results, key=lambda item: int(item[0]["id"])):
        note = ""
        if outcome == "killed":
            tally["killed"] += 1
        elif outcome == "proved":
            note = f"proved equivalent by eqy: {proofs[row['id']]['reason']}"
            tally["proved equivalent"] += 1
        elif outcome == "survived" and row["id"] in waived:
            note = f"waived: {waived[row['id']]}"
            tally["waived"] += 1
        else:
            tally["failed"] += 1
        print(f"m{int(row['id']):02d} {row['unit']:<10} {row['kind']:<7} {outcome:<9} "
              f"{row['file']}:{row['line']} {note}")
        if outcome != "killed" and detail:
            print(f"      {detail}")
    print(", ".join(f"{tally[name]} {name}" for name in ("killed", "proved equivalent", "waived")))
    passed = tally["killed"] + tally["proved equivalent"] + tally["waived"]
    print(f"mutants: {passed} passed, {tally['failed']} failed")
    return 0 if tally["failed"] == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
