"""Cocotb runs of the pile-up weighting unit: unit testbenches and top-level tests."""
from pathlib import Path

PUW_DIR = Path(__file__).resolve().parent
FILELIST = "dv/puw/rjec_puw_tb.f"

# Unit testbenches: dv/puw/unit/test_rjec_puw_<unit>.py runs against module rjec_puw_<unit>.
PUW_TESTS = [
    {"name": f"puw_unit_{path.stem[len('test_rjec_puw_'):]}", "group": "puw_unit",
     "top": path.stem[len("test_"):], "modules": f"puw.unit.{path.stem}", "seed": 1,
     "filelist": FILELIST}
    for path in sorted((PUW_DIR / "unit").glob("test_rjec_puw_*.py"))
]

# Known failures: cocotb test names and assertion labels whose failure is counted as known, each
# listed in the known issues with its reason.
TOP_TESTS = [
    ("throughput", 201, ()),
    ("full_slot", 202, ()),
    ("corners", 203, ()),
    ("faults", 204, ()),
    ("registers", 205, ()),
    ("reset", 206, ()),
    ("robust", 207, ()),
    ("accuracy", 208, ()),
]

PUW_TESTS += [
    {"name": f"puw_top_{name}", "group": "puw_top", "top": "rjec_puw_top",
     "modules": f"puw.top.test_puw_{name}", "seed": seed, "filelist": FILELIST, "known": list(known),
     "long": name in ("robust", "accuracy")}
    for name, seed, known in TOP_TESTS
]

# The coverage run takes a shorter chain. Every point of the weighting unit that the full chain
# reaches is also reached by the unit's other tests.
PUW_TESTS.append(
    {"name": "puw_top_chain", "group": "puw_top", "top": "rjec_puw_chain_tb",
     "modules": "puw.top.test_puw_chain", "seed": 209, "filelist": "dv/puw/top/rjec_puw_chain.f", "long": True,
     "known": [], "coverage_env": {"RJEC_CHAIN_EVENTS": "20"}})
