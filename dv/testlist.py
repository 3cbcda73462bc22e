"""Every cocotb run of make test: the toplevel, its test modules, seed and build parameters."""
from pathlib import Path

FULL = {"PileupPresent": 1, "ResidualPresent": 1}
NO_PILEUP = {"PileupPresent": 0, "ResidualPresent": 1}
NO_RESIDUAL = {"PileupPresent": 1, "ResidualPresent": 0}
BARE = {"PileupPresent": 0, "ResidualPresent": 0}

UNIT_DIR = Path(__file__).resolve().parent / "unit"

# Unit testbenches: dv/unit/test_rjec_<unit>.py runs against module rjec_<unit>.
TESTS = [
    {"name": f"unit_{path.stem[len('test_rjec_'):]}", "group": "unit",
     "top": path.stem[len("test_"):], "modules": path.stem, "seed": 1}
    for path in sorted(UNIT_DIR.glob("test_rjec_*.py"))
]

TESTS += [
    {"name": "top_basic_full", "group": "top", "top": "rjec_top", "modules": "test_top_basic", "seed": 1, "params": FULL},
    {"name": "top_basic_no_pileup", "group": "top", "top": "rjec_top", "modules": "test_top_basic", "seed": 1, "params": NO_PILEUP},
    {"name": "top_basic_no_residual", "group": "top", "top": "rjec_top", "modules": "test_top_basic", "seed": 1, "params": NO_RESIDUAL},
    {"name": "top_basic_bare", "group": "top", "top": "rjec_top", "modules": "test_top_basic", "seed": 1, "params": BARE},
    {"name": "top_throughput_full", "group": "top", "top": "rjec_top", "modules": "test_top_throughput", "seed": 2, "params": FULL},
    {"name": "top_throughput_bare", "group": "top", "top": "rjec_top", "modules": "test_top_throughput", "seed": 2, "params": BARE},
    {"name": "top_random_full", "group": "top", "top": "rjec_top", "modules": "test_top_random", "seed": 3, "params": FULL},
    {"name": "top_random_no_pileup", "group": "top", "top": "rjec_top", "modules": "test_top_random", "seed": 3, "params": NO_PILEUP},
    {"name": "top_random_no_residual", "group": "top", "top": "rjec_top", "modules": "test_top_random", "seed": 3, "params": NO_RESIDUAL},
    {"name": "top_random_bare", "group": "top", "top": "rjec_top", "modules": "test_top_random", "seed": 3, "params": BARE},
    {"name": "top_corners_full", "group": "top", "top": "rjec_top", "modules": "test_top_corners", "seed": 4, "params": FULL},
    {"name": "top_config_full", "group": "top", "top": "rjec_top", "modules": "test_top_config", "seed": 5, "params": FULL},
    {"name": "top_status_full", "group": "top", "top": "rjec_top", "modules": "test_top_status", "seed": 7, "params": FULL},
    {"name": "top_reset_full", "group": "top", "top": "rjec_top", "modules": "test_top_reset", "seed": 6, "params": FULL},
    {"name": "top_robust_full", "group": "top", "top": "rjec_top", "modules": "test_top_robust", "seed": 11, "params": FULL, "long": True},
    {"name": "top_robust_no_pileup", "group": "top", "top": "rjec_top", "modules": "test_top_robust", "seed": 12, "params": NO_PILEUP, "long": True},
    {"name": "top_robust_no_residual", "group": "top", "top": "rjec_top", "modules": "test_top_robust", "seed": 13, "params": NO_RESIDUAL, "long": True},
    {"name": "top_robust_bare", "group": "top", "top": "rjec_top", "modules": "test_top_robust", "seed": 14, "params": BARE},
    {"name": "top_accuracy_full", "group": "top", "top": "rjec_top", "modules": "test_top_accuracy", "seed": 21, "params": FULL},
    {"name": "top_framing_full", "group": "top", "top": "rjec_top", "modules": "test_top_framing", "seed": 31, "params": FULL},
    {"name": "top_arith_full", "group": "top", "top": "rjec_top", "modules": "test_top_arith", "seed": 41, "params": FULL},
]

from cone.testlist import CONE_TESTS  # noqa: E402

TESTS += CONE_TESTS

from puw.testlist import PUW_TESTS  # noqa: E402

TESTS += PUW_TESTS

from tag.testlist import TAG_TESTS  # noqa: E402

TESTS += TAG_TESTS

from menu.testlist import MENU_TESTS  # noqa: E402

TESTS += MENU_TESTS
