"""Cocotb runs of the jet tagger: unit testbenches and top-level tests."""
from pathlib import Path

TAG_DIR = Path(__file__).resolve().parent
FILELIST = "dv/tag/rjec_tag_tb.f"

# Unit testbenches: dv/tag/unit/test_rjec_tag_<unit>.py runs against module rjec_tag_<unit>.
TAG_TESTS = [
    {"name": f"tag_unit_{path.stem[len('test_rjec_tag_'):]}", "group": "tag_unit",
     "top": path.stem[len("test_"):], "modules": f"tag.unit.{path.stem}", "seed": 1,
     "filelist": FILELIST}
    for path in sorted((TAG_DIR / "unit").glob("test_rjec_tag_*.py"))
]


def top_test(name, seed, known=(), long=False):
    """A top-level run of dv/tag/top/test_tag_<name>.py. known holds the cocotb test names and
    assertion labels whose failure is counted as known, each listed in the known issues."""
    return {"name": f"tag_top_{name}", "group": "tag_top", "top": "rjec_tag_top",
            "modules": f"tag.top.test_tag_{name}", "seed": seed, "filelist": FILELIST,
            "known": list(known), "long": long}


# TOP-LEVEL TESTS
TAG_TESTS += [
    top_test("throughput", 301),
    top_test("burst", 302),
    top_test("modes", 303),
    top_test("registers", 304),
    top_test("faults", 305),
    top_test("reset", 306),
    top_test("robust", 307, long=True),
]

# ACCURACY AND CORNERS
TAG_TESTS += [
    top_test("accuracy", 311, long=True),
    top_test("corners", 312),
]
