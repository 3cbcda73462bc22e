"""Cocotb runs of the Level-1 menu unit: unit testbenches and top-level tests."""
from pathlib import Path

MENU_DIR = Path(__file__).resolve().parent
FILELIST = "dv/menu/rjec_menu_tb.f"

# Unit testbenches: dv/menu/unit/test_rjec_menu_<unit>.py runs against module rjec_menu_<unit>.
MENU_TESTS = [
    {"name": f"menu_unit_{path.stem[len('test_rjec_menu_'):]}", "group": "menu_unit",
     "top": path.stem[len("test_"):], "modules": f"menu.unit.{path.stem}", "seed": 1,
     "filelist": FILELIST}
    for path in sorted((MENU_DIR / "unit").glob("test_rjec_menu_*.py"))
]


def top_test(name, seed, known=(), long=False):
    """A top-level run of dv/menu/top/test_menu_<name>.py. known holds the cocotb test names and
    assertion labels whose failure is counted as known, each listed in the known issues."""
    return {"name": f"menu_top_{name}", "group": "menu_top", "top": "rjec_menu_top",
            "modules": f"menu.top.test_menu_{name}", "seed": seed, "filelist": FILELIST,
            "known": list(known), "long": long}


# TOP-LEVEL TESTS
MENU_TESTS += [
    top_test("throughput", 401, long=True),
    top_test("faults", 402),
    top_test("modes", 403),
    top_test("prescale", 404),
    top_test("latch", 405),
    top_test("registers", 406),
    top_test("reset", 407),
    top_test("review", 408),
]

# ACCURACY, CORNERS AND ROBUSTNESS
MENU_TESTS += [
    top_test("accuracy", 411, long=True),
    top_test("corners", 412),
    top_test("robust", 413, long=True),
]
