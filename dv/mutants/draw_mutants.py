#!/usr/bin/env python3
"""Draws mutant lines from the units' RTL with shuf and appends them to the mutant table."""
import argparse
import csv
import random
import re
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.csv"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

ENGINE_UNITS = {
    "framer": ["rjec_framer.sv", "rjec_crc64.sv"],
    "bin_search": ["rjec_bin_search.sv"],
    "pileup": ["rjec_pileup.sv"],
    "logpt": ["rjec_logpt.sv"],
    "horner": ["rjec_horner.sv"],
    "residual": ["rjec_residual.sv"],
    "apply": ["rjec_apply.sv"],
    "sorter": ["rjec_sorter.sv"],
    "sums": ["rjec_sums.sv"],
    "regs": ["rjec_regs.sv"],
}

CONE_UNITS = {
    "cone_framer": ["rjec_cand_framer.sv"],
    "cone_sorter": ["cone/rjec_cone_sorter.sv"],
    "cone_dr2": ["rjec_dr2.sv"],
    "cone_seed_loop": ["cone/rjec_cone_seed_loop.sv"],
    "cone_jet_engine": ["cone/rjec_cone_jet_engine.sv"],
    "cone_tau_engine": ["cone/rjec_cone_tau_engine.sv"],
    "cone_sums": ["cone/rjec_cone_sums.sv"],
    "cone_search": ["cone/rjec_cone_search.sv"],
    "cone_results": ["cone/rjec_cone_results.sv"],
    "cone_jet_out": ["cone/rjec_cone_jet_out.sv"],
    "cone_tau_out": ["cone/rjec_cone_tau_out.sv"],
    "cone_regs": ["cone/rjec_cone_regs.sv"],
}

# Hand-written files only: the generated tables are left out, and the shared
# leaves in rtl/ keep their rows with the blocks that drew them first.
PUW_UNITS = {
    "puw_pkg": ["puw/rjec_puw_pkg.sv"],
    "puw_front": ["puw/rjec_puw_front.sv"],
    "puw_vertex": ["puw/rjec_puw_vertex.sv"],
    "puw_decide": ["puw/rjec_puw_decide.sv"],
    "puw_activity": ["puw/rjec_puw_activity.sv"],
    "puw_weight": ["puw/rjec_puw_weight.sv"],
    "puw_pass": ["puw/rjec_puw_pass.sv"],
    "puw_out": ["puw/rjec_puw_out.sv"],
    "puw_regs": ["puw/rjec_puw_regs.sv"],
    "puw_top": ["puw/rjec_puw_top.sv"],
}

TAG_UNITS = {
    "tag_front": ["tag/rjec_tag_front.sv"],
    "tag_lane": ["tag/rjec_tag_lane.sv"],
    "tag_leaf_sum": ["tag/rjec_tag_leaf_sum.sv"],
    "tag_forest": ["tag/rjec_tag_forest.sv"],
    "tag_release": ["tag/rjec_tag_release.sv"],
    "tag_out": ["tag/rjec_tag_out.sv"],
    "tag_regs": ["tag/rjec_tag_regs.sv"],
    "tag_top": ["tag/rjec_tag_top.sv"],
    "tag_ram": ["rjec_ram_1r1w.sv"],
}

MENU_UNITS = {
    "menu_front": ["menu/rjec_menu_front.sv"],
    "menu_sums": ["menu/rjec_menu_sums.sv"],
    "menu_pair_cell": ["menu/rjec_menu_pair_cell.sv"],
    "menu_pairs": ["menu/rjec_menu_pairs.sv"],
    "menu_decision": ["menu/rjec_menu_decision.sv"],
    "menu_rates": ["menu/rjec_menu_rates.sv"],
    "menu_line": ["menu/rjec_menu_line.sv"],
    "menu_regs": ["menu/rjec_menu_regs.sv"],
    "menu_top": ["menu/rjec_menu_top.sv"],
}

# The run that a unit's mutants go against: its own unit testbench, or the
# nearest one that contains the unit.
ENGINE_TESTS = {unit: f"unit_{unit}" for unit in ENGINE_UNITS}
CONE_TESTS = {
    "cone_framer": "cone_unit_cand_framer",
    "cone_sorter": "cone_unit_sorter",
    "cone_dr2": "cone_unit_jet_engine",
    "cone_seed_loop": "cone_unit_jet_engine",
    "cone_jet_engine": "cone_unit_jet_engine",
    "cone_tau_engine": "cone_unit_search",
    "cone_sums": "cone_unit_search",
    "cone_search": "cone_unit_search",
    "cone_results": "cone_unit_results",
    "cone_jet_out": "cone_unit_top",
    "cone_tau_out": "cone_unit_top",
    "cone_regs": "cone_unit_regs",
}
PUW_TESTS = {
    "puw_pkg": "puw_unit_top",
    "puw_front": "puw_unit_top",
    "puw_vertex": "puw_unit_vertex",
    "puw_decide": "puw_unit_top",
    "puw_activity": "puw_unit_pass",
    "puw_weight": "puw_unit_pass",
    "puw_pass": "puw_unit_pass",
    "puw_out": "puw_unit_out",
    "puw_regs": "puw_unit_regs",
    "puw_top": "puw_unit_top",
}

TAG_TESTS = {
    "tag_front": "tag_top_faults",
    "tag_lane": "tag_unit_forest",
    "tag_leaf_sum": "tag_unit_forest",
    "tag_forest": "tag_unit_forest",
    "tag_release": "tag_top_burst",
    "tag_out": "tag_top_faults",
    "tag_regs": "tag_unit_regs",
    "tag_top": "tag_top_modes",
    "tag_ram": "tag_top_burst",
}

MENU_TESTS = {
    "menu_front": "menu_top_faults",
    "menu_sums": "menu_top_corners",
    "menu_pair_cell": "menu_unit_pairs",
    "menu_pairs": "menu_unit_pairs",
    "menu_decision": "menu_top_prescale",
    "menu_rates": "menu_top_latch",
    "menu_line": "menu_top_throughput",
    "menu_regs": "menu_top_registers",
    "menu_top": "menu_top_throughput",
}

BLOCKS = {
    "engine": (ENGINE_UNITS, ENGINE_TESTS),
    "cone": (CONE_UNITS, CONE_TESTS),
    "puw": (PUW_UNITS, PUW_TESTS),
    "tag": (TAG_UNITS, TAG_TESTS),
    "menu": (MENU_UNITS, MENU_TESTS),
}

CONTROL_NAME = re.compile(
    r"\b\w*(valid|last|is_end|state|open|count|timeout|mode|active|ready|slverr|clear|"
    r"enable|_en|_we|_re|sel|run|drain|saturat|clamp|flag|over|missing|stray|error|received|"
    r"forwarded|age|setup|read_only|pending|hit|access|full_scale)\w*\b",
    re.IGNORECASE)

# Fixed operator list, tried on the expression part of a line.
OPERATORS = [
    ("&&", "||"), ("||", "&&"), ("==", "!="), ("!=", "=="),
    (" < ", " <= "), (" <= ", " < "), (" > ", " >= "), (" >= ", " > "),
    (" + ", " - "), (" - ", " + "), (" & ", " | "), (" | ", " & "), (" ^ ", " & "),
    ("1'b1", "1'b0"), ("1'b0", "1'b1"), (">>", "<<"), ("<<", ">>"),
]
NEGATIONS = [(re.compile(r"!\s*(?=[\w(])"), "")]


def expression_span(text):
    """Returns (start, end) of the part of a line that a mutant may touch, or None."""
    stripped = text.split("//")[0]
    match = re.match(r"\s*(?:end\s+)?(?:else\s+)?if\s*\((.*)\)\s*(begin)?\s*$", stripped)
    if match:
        return match.start(1), match.end(1)
    match = re.match(r"\s*(?:assign\s+)?[\w.\[\]:+\s]+?(<=|=)\s*(.*);\s*$", stripped)
    if match and not re.match(r"\s*(localparam|parameter|logic|typedef|input|output|for)\b", stripped):
        return match.start(2), match.end(2)
    return None


def candidates(text):
    span = expression_span(text)
    if span is None:
        return []
    start, end = span
    expr = text[start:end]
    found = []
    for old, new in OPERATORS:
        pos = expr.find(old)
        if pos >= 0 and not (old in ("<<", ">>") and ("<<<" in expr or ">>>" in expr)):
            found.append(text[:start] + expr[:pos] + new + expr[pos + len(old):] + text[end:])
    for pattern, repl in NEGATIONS:
        match = pattern.search(expr)
        if match and not expr[match.start():].startswith("!="):
            found.append(text[:start] + expr[:match.start()] + repl + expr[match.end():] + text[end:])
    if text.lstrip().startswith(("if", "end else if", "else if")):
        found.append(text[:start] + "!(" + expr + ")" + text[end:])
    return found


def classify(text):
    """Conditions, handshake and state assignments, and pure boolean terms are control."""
    stripped = text.split("//")[0].strip()
    if stripped.startswith(("if", "else if", "end else if")):
        return "control"
    lhs, _, rhs = re.split(r"(<=|=)", stripped.replace("assign ", ""), maxsplit=1)
    if CONTROL_NAME.search(lhs):
        return "control"
    if re.fullmatch(r"\s*1'b[01]\s*;?\s*", rhs):
        return "control"
    arithmetic = re.search(r"[-+*]|>>|<<|\{", rhs)
    boolean = re.search(r"&&|\|\||==|!=|!", rhs)
    return "control" if boolean and not arithmetic else "data"


def pool(units):
    rows = []
    for unit, files in units.items():
        for name in files:
            path = ROOT / "rtl" / name
            guarded = False
            assertions = False
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                # Assertion helpers, under SYNTHESIS guards or in a module's
                # ASSERTIONS section, are not design logic.
                if text.strip().startswith("`ifndef SYNTHESIS"):
                    guarded = True
                elif text.strip().startswith("`endif"):
                    guarded = False
                elif text.strip() == "// ASSERTIONS":
                    assertions = True
                elif text.strip().startswith("endmodule"):
                    assertions = False
                if guarded or assertions or "RJEC_" in text or text.strip().startswith("//") \
                        or "rst_ni" in text:
                    continue
                if candidates(text):
                    rows.append(f"{unit}\t{name}\t{number}\t{classify(text)}")
    return rows


def shuf(lines, count, seed):
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"], capture_output=True).stdout
    seed_file = ROOT / "build" / "mutants" / "shuf.seed"
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes(source)
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                         input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in out.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="rendezvous-jec")
    parser.add_argument("--block", choices=sorted(BLOCKS), default="engine")
    parser.add_argument("--first-id", type=int, default=0,
                        help="lowest id of the new rows, above every id that ever left the table")
    args = parser.parse_args()
    units, tests = BLOCKS[args.block]

    existing = []
    notes = ["# Deliberate test bugs: each row is one fault planted in a copy of the RTL.\n"]
    if TABLE.exists():
        with open(TABLE, newline="") as handle:
            table_lines = handle.readlines()
        notes = [line for line in table_lines if line.startswith("#")] or notes
        existing = list(csv.DictReader(line for line in table_lines if not line.startswith("#")))
    # Pool rows name their file from rtl/, table rows from the root.
    taken = {(row["file"], row["line"]) for row in existing}
    lines = [row for row in pool(units)
             if (f"rtl/{row.split(chr(9))[1]}", row.split(chr(9))[2]) not in taken]
    control = [row for row in lines if row.endswith("control")]
    data = [row for row in lines if row.endswith("data")]
    drawn = shuf(control, args.count // 2, args.seed) + shuf(data, args.count - args.count // 2, args.seed)

    chooser = random.Random(args.seed)
    next_id = max([int(row["id"]) + 1 for row in existing] + [args.first_id, 1])
    for row in drawn:
        unit, name, number, kind = row.split("\t")
        text = (ROOT / "rtl" / name).read_text().splitlines()[int(number) - 1]
        new = chooser.choice(candidates(text))
        existing.append({"id": next_id, "unit": unit, "file": f"rtl/{name}", "line": number,
                         "kind": kind, "old": text.strip(), "new": new.strip(),
                         "test": tests[unit]})
        next_id += 1

    # The notes at the top of the table stay, and rows end in a bare newline.
    with open(TABLE, "w", newline="") as handle:
        handle.writelines(notes)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(existing)
    print(f"{len(drawn)} rows added, {len(existing)} in the table")


if __name__ == "__main__":
    main()
