"""Cocotb runs of the cone finder: unit testbenches and top-level tests."""
from pathlib import Path

CONE_DIR = Path(__file__).resolve().parent
FILELIST = "dv/cone/rjec_cone_tb.f"

# Unit testbenches: dv/cone/unit/test_<module>.py runs against that module, a finder unit
# rjec_cone_<unit> or a shared leaf such as rjec_cand_framer, as cone_unit_<unit>.
# The sorter's testbench starts with the long runs, since with coverage on it is the second
# longest run of the list.
CONE_TESTS = [
    {"name": "cone_unit_" + path.stem[len("test_rjec_"):].removeprefix("cone_"),
     "group": "cone_unit", "top": path.stem[len("test_"):], "modules": f"cone.unit.{path.stem}",
     "seed": 1, "filelist": FILELIST, "long": path.stem == "test_rjec_cone_sorter"}
    for path in sorted((CONE_DIR / "unit").glob("test_rjec_*.py"))
]

TOP_TESTS = [
    ("basic", 101),
    ("throughput", 102),
    ("corners", 103),
    ("faults", 104),
    ("registers", 105),
    ("reset", 106),
    ("robust", 107),
    ("accuracy", 108),
]

CONE_TESTS += [
    {"name": f"cone_top_{name}", "group": "cone_top", "top": "rjec_cone_top",
     "modules": f"cone.top.test_cone_{name}", "seed": seed, "filelist": FILELIST,
     "long": name == "robust"}
    for name, seed in TOP_TESTS
]

CONE_TESTS.append(
    {"name": "cone_top_chain", "group": "cone_top", "top": "rjec_chain_tb",
     "modules": "cone.top.test_cone_chain", "seed": 109,
     "filelist": "dv/cone/top/rjec_chain.f", "long": True})
