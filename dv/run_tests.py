"""Runs the cocotb test list on the chosen simulator and reports one line per run."""
import argparse
import concurrent.futures
import hashlib
import os
import re
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ET
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))

from testlist import TESTS  # noqa: E402

SIMULATOR_HOOK = ROOT / "tools" / "sim_cocotb.sh"
FILELIST_OVERRIDE = None


def default_simulator():
    """SIM from the environment, else the default of the tool make include."""
    if os.environ.get("SIM"):
        return os.environ["SIM"]
    match = re.search(r"^SIM\s*\?=\s*(\S+)", (ROOT / "tools" / "tools.mk").read_text(), re.M)
    return match[1] if match else None


def filelist_of(entry):
    return FILELIST_OVERRIDE or entry.get("filelist", "dv/rjec_tb.f")


def build_key(entry, coverage):
    """Runs with the same key share one Verilator model."""
    params = ",".join(f"{k}={v}" for k, v in sorted(entry.get("params", {}).items()))
    text = f"{entry['top']}|{params}|{filelist_of(entry)}|{coverage}"
    return f"{entry['top']}-{hashlib.sha1(text.encode()).hexdigest()[:10]}"


def command(sim, entry, build_dir, coverage, obj=None, skip_build=False):
    params = [f"{k}={v}" for k, v in entry.get("params", {}).items()]
    args = [str(build_dir), entry["top"], entry["modules"], str(entry["seed"]), filelist_of(entry),
            *params]
    if sim == "verilator":
        cmd = [sys.executable, str(ROOT / "dv" / "sim_verilator.py"), *args]
        if coverage:
            cmd.append("--coverage")
        if obj:
            cmd += ["--obj", str(obj)]
        if skip_build:
            cmd.append("--skip-build")
        return cmd
    return [str(SIMULATOR_HOOK), *args]


def judge(build_dir, sim, known_names=(), exit_code=0):
    """Returns (passed, failed, known, problems) of one run.

    known_names holds test names and assertion labels of known failures. A failing test or a
    failed assertion named there counts as known instead of failed, as does a test that failed
    only because the simulator stopped on such an assertion. A listed name that did not fail is
    reported, so that the list is trimmed when the design is mended."""
    problems = []
    results = build_dir / "results.xml"
    passed = failed = known = 0
    if not results.exists():
        return 0, 1, 0, ["no results file"] + ([f"runner exit {exit_code}"] if exit_code else [])
    try:
        tree = ET.parse(results)
    except ET.ParseError as err:
        return 0, 1, 0, [f"unreadable results: {err}"]
    matched = set()

    # ASSERTIONS IN THE LOG
    log = build_dir / "sim.log"
    assertions = []
    if log.exists():
        assertions = [line.strip() for line in log.read_text(errors="replace").splitlines()
                      if "assertion" in line and "failed" in line]
    unknown_assertions = []
    for line in assertions:
        label = next((name for name in known_names if name in line), None)
        if label is None:
            unknown_assertions.append(line)
        else:
            matched.add(label)
    stopped_on_known = bool(assertions) and not unknown_assertions

    # TESTS
    for case in tree.iter("testcase"):
        name = case.get("name")
        outcome = case.find("failure") if case.find("failure") is not None else case.find("error")
        if outcome is not None:
            text = f"{outcome.get('message', '')} {outcome.text or ''}"
            if name in known_names:
                matched.add(name)
                known += 1
                problems.append(f"{name} failed (known)")
            elif stopped_on_known and "SimFailure" in text:
                known += 1
                problems.append(f"{name} failed (known): the simulator stopped on a known assertion")
            else:
                failed += 1
                problems.append(f"{name} failed")
        elif case.find("skipped") is not None:
            failed += 1
            problems.append(f"{name} skipped")
        else:
            passed += 1
    if passed + failed + known == 0:
        problems.append("no test ran")
        failed += 1

    # RUN
    if assertions:
        if unknown_assertions:
            failed += 1
            problems.append(unknown_assertions[0])
        else:
            known += 1
            problems.append(f"{assertions[0]} (known)")
    if sim != "verilator":
        # The hook keeps the simulator's exit status, which a failed test does not change.
        rc_file = build_dir / "sim.rc"
        exit_code = rc_file.read_text().strip() if rc_file.exists() else "missing"
    stopped = str(exit_code) != "0"
    if stopped:
        if stopped_on_known:
            problems.append(f"simulator exit {exit_code} after a known assertion")
        else:
            failed += 1
            problems.append(f"simulator exit {exit_code}")
    # A simulator that stops at its first failed assertion cannot show the others.
    if not (stopped and stopped_on_known):
        for name in sorted(set(known_names) - matched):
            problems.append(f"{name} is listed as a known failure but did not fail")
    return passed, failed, known, problems


# One Verilator model per build key: the first run of a key builds it, the others wait.
BUILDS = {}
BUILDS_LOCK = threading.Lock()


def claim_build(key):
    """Returns (event, owner): the owner builds and sets the event."""
    with BUILDS_LOCK:
        if key in BUILDS:
            return BUILDS[key], False
        BUILDS[key] = threading.Event()
        return BUILDS[key], True


def run_one(sim, entry, build_root, coverage):
    build_dir = build_root / entry["name"]
    build_dir.mkdir(parents=True, exist_ok=True)
    for stale in ("results.xml", "sim.rc", "coverage.dat", "times.txt"):
        (build_dir / stale).unlink(missing_ok=True)
    start = time.time()
    obj = None
    skip_build = False
    built = None
    if sim == "verilator":
        key = build_key(entry, coverage)
        obj = build_root / "_models" / key
        built, owner = claim_build(key)
        if not owner:
            built.wait()
            skip_build = (obj / entry["top"]).exists()
    env = {**os.environ, "SIM": sim, **(entry.get("coverage_env", {}) if coverage else {})}
    try:
        with open(build_dir / "run.log", "w") as out:
            exit_code, cpu = run_process(command(sim, entry, build_dir, coverage, obj, skip_build),
                                         out, env, entry.get("timeout", 1800))
    finally:
        if built is not None and not skip_build:
            built.set()
    if sim == "verilator":
        (build_dir / "sim.log").write_text((build_dir / "run.log").read_text(errors="replace"))
    passed, failed, known, problems = judge(build_dir, sim, entry.get("known", ()), exit_code)
    seconds = time.time() - start
    # The mutant runner starts the rows whose test took longest here first.
    (build_dir / "times.txt").write_text(f"wall {seconds:.1f}\ncpu {cpu:.1f}\n")
    return entry, passed, failed, known, problems, seconds, cpu


def descendants(pid):
    children = {}
    for stat in Path("/proc").glob("[0-9]*/stat"):
        try:
            fields = stat.read_text().rsplit(")", 1)[1].split()
        except OSError:
            continue
        children.setdefault(int(fields[1]), []).append(int(stat.parent.name))
    found, queue = [], [pid]
    while queue:
        for child in children.get(queue.pop(), []):
            found.append(child)
            queue.append(child)
    return found


def run_process(cmd, out, env, timeout):
    """Exit status and CPU seconds of one run, its build and simulator included."""
    proc = subprocess.Popen(cmd, stdout=out, stderr=subprocess.STDOUT, cwd=ROOT, env=env)
    expired = threading.Event()

    def stop():
        # Kill the whole tree, since a simulator left behind would hold a core to the end.
        expired.set()
        for pid in [proc.pid, *descendants(proc.pid)]:
            try:
                os.kill(pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

    timer = threading.Timer(timeout, stop)
    timer.start()
    try:
        _, status, usage = os.wait4(proc.pid, 0)
    finally:
        timer.cancel()
    # Reaped here, so that wait4 can report the children's CPU time.
    proc.returncode = os.waitstatus_to_exitcode(status)
    if expired.is_set():
        raise subprocess.TimeoutExpired(cmd, timeout)
    return proc.returncode, usage.ru_utime + usage.ru_stime


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", default=default_simulator(),
                        help="verilator, or the simulator of the tool hook (default: SIM)")
    parser.add_argument("--group", action="append", help="unit, top, ... (default all)")
    parser.add_argument("--only", action="append", help="run entries with these names")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--build", default=None)
    parser.add_argument("--filelist", default=None, help="run against another copy of the RTL")
    args = parser.parse_args()
    if not args.sim:
        parser.error("no simulator: give --sim or set SIM")
    global FILELIST_OVERRIDE
    FILELIST_OVERRIDE = args.filelist and str(Path(args.filelist).resolve())

    entries = [t for t in TESTS
               if (not args.group or t["group"] in args.group)
               and (not args.only or t["name"] in args.only)]
    if not entries:
        print("no test selected")
        print("0 passed, 1 failed")
        return 1
    # The longest runs (chained blocks, robustness campaigns, the weighting unit's and
    # the tagger's accuracy tests) start first, so that none of them is left alone at
    # the end.
    entries.sort(key=lambda entry: not entry.get("long", False))
    if args.sim == "verilator":
        # Builders first, so that no worker waits on a model that is not being built.
        seen = set()
        first, rest = [], []
        for entry in entries:
            key = build_key(entry, args.coverage)
            (rest if key in seen else first).append(entry)
            seen.add(key)
        entries = first + rest
    build_root = Path(args.build or ROOT / "build" / f"test-{args.sim}").resolve()
    total_pass = total_fail = total_known = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, args.sim, e, build_root, args.coverage) for e in entries]
        for fut in concurrent.futures.as_completed(futures):
            try:
                entry, passed, failed, known, problems, secs, cpu = fut.result()
            except subprocess.TimeoutExpired as err:
                print(f"FAIL  time-out {err}", flush=True)
                total_fail += 1
                continue
            verdict = "FAIL" if failed else "KNOWN" if known else "PASS"
            print(f"{verdict:<5} {entry['name']:<28} {passed:3d} passed {failed:3d} failed "
                  f"{known:3d} known  {secs:6.1f} s {cpu:7.1f} s CPU")
            for p in problems:
                print(f"        {p}")
            sys.stdout.flush()
            total_pass += passed
            total_fail += failed
            total_known += known
    print(f"test: {total_pass} passed, {total_fail} failed, {total_known} known failures")
    return 0 if total_fail == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
