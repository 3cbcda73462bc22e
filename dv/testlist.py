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
]
