"""Passes a cocotb run only if its results file lists tests and every one of them passed."""
import sys
import xml.etree.ElementTree as ET
from pathlib import Path


def main():
    run_dir = Path(sys.argv[1])
    expected = sys.argv[2:]
    problems = []

    results = run_dir / "results.xml"
    cases = []
    if not results.exists():
        problems.append("no results file")
    else:
        try:
            cases = list(ET.parse(results).iter("testcase"))
        except ET.ParseError as err:
            problems.append(f"unreadable results: {err}")

    names = [case.get("name") for case in cases]
    for case in cases:
        for outcome in ("failure", "error", "skipped"):
            if case.find(outcome) is not None:
                problems.append(f"{case.get('name')}: {outcome}")
    for name in expected:
        if name not in names:
            problems.append(f"{name} did not run")
    if results.exists() and not cases:
        problems.append("no test ran")

    # The simulator's own exit status catches a failed assertion or $error.
    status_file = run_dir / "sim.rc"
    status = status_file.read_text().strip() if status_file.exists() else "missing"
    if status != "0":
        problems.append(f"simulator exit status {status}")

    for case in cases:
        properties = {item.get("name"): item.get("value") for item in case.iter("property")}
        simulated = properties.get("sim_time_duration", "?")
        unit = properties.get("sim_time_unit", "")
        print(f"{case.get('name')}: {simulated} {unit} simulated in {float(case.get('time', 0)):.0f} s")
    if problems:
        for problem in problems:
            print(f"FAIL: {problem}")
        return 1
    print(f"PASS: {', '.join(names)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
