"""Runs one cocotb test module on Verilator, from random initial state with assertions on."""
import argparse
import fcntl
import hashlib
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parent.parent
RUNTIME_ROOT = ROOT / "build" / "verilator-runtime"
TIMESCALE = ("1ns", "1ps")
# Variables of the generated makefiles that name the model's own files. Every
# other one sets how the runtime library compiles, so a model and the runtime
# it links must agree on it.
MODEL_VARIABLES = {"VM_CLASSES_FAST", "VM_CLASSES_SLOW", "VM_SUPPORT_FAST", "VM_SUPPORT_SLOW",
                   "VM_USER_CLASSES", "VM_USER_DIR", "VM_USER_LDLIBS", "VM_PARALLEL_BUILDS"}


def read_filelist(path):
    """Sources and include folders of a file list, with nested -F lists."""
    sources, incdirs = [], []
    listing = (ROOT / path).resolve()
    base = listing.parent
    for line in listing.read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-F "):
            nested_sources, nested_incdirs = read_filelist(base / line[3:].strip())
            sources += nested_sources
            incdirs += nested_incdirs
        elif line.startswith("+incdir+"):
            incdirs.append(base / line[len("+incdir+"):])
        else:
            sources.append(base / line)
    return sources, incdirs


def make_variables(folder):
    """The VM_ variables of a Verilator output folder's makefiles, less the model's own files."""
    text = "\n".join((folder / name).read_text() for name in ("Vtop.mk", "Vtop_classes.mk"))
    values = {}
    for match in re.finditer(r"^(VM_\w+)\s*(\+?=)(.*)$", text.replace("\\\n", " "), re.M):
        name, value = match[1], " ".join(match[3].split())
        values[name] = f"{values.get(name, '')} {value}".strip() if match[2] == "+=" else value
    return {name: value for name, value in values.items() if name not in MODEL_VARIABLES}


def first_line(*command):
    return subprocess.run(command, capture_output=True, text=True, check=True).stdout.split("\n")[0]


def runtime(build_args, make_flags):
    """Folder of Verilator's runtime objects for these build flags, built on first use.

    The objects are compiled from the makefiles that Verilator writes for an empty module with
    the same flags, so they match what each model would otherwise compile for itself."""
    identity = [first_line("verilator", "--version"), first_line("c++", "--version"), *build_args,
                *make_flags]
    key = hashlib.sha1("\n".join(identity).encode()).hexdigest()[:10]
    folder = RUNTIME_ROOT / key
    RUNTIME_ROOT.mkdir(parents=True, exist_ok=True)

    # Models that build side by side wait here while the first one builds the runtime. It is
    # built in a scratch folder and renamed, so a folder under its key is always complete.
    with open(RUNTIME_ROOT / f"{key}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if (folder / "objects.txt").exists():
            return folder
        scratch = RUNTIME_ROOT / f"{key}.partial"
        shutil.rmtree(scratch, ignore_errors=True)
        scratch.mkdir()
        (scratch / "runtime_stub.sv").write_text("module runtime_stub;\nendmodule\n")
        subprocess.run(["verilator", "--cc", "--vpi", "--public-flat-rw", "--prefix", "Vtop",
                        "--top-module", "runtime_stub", "-Mdir", str(scratch), *build_args,
                        "--timescale", "/".join(TIMESCALE), str(scratch / "runtime_stub.sv")],
                       check=True)
        variables = make_variables(scratch)
        names = f"{variables.get('VM_GLOBAL_FAST', '')} {variables.get('VM_GLOBAL_SLOW', '')}"
        objects = [f"{name}.o" for name in names.split()]
        subprocess.run(["make", "-j", "4", "-C", str(scratch), "-f", "Vtop.mk", *objects],
                       env={**os.environ, "MAKEFLAGS": " ".join(make_flags)}, check=True)
        (scratch / "objects.txt").write_text("".join(f"{name}\n" for name in objects))
        shutil.rmtree(folder, ignore_errors=True)
        scratch.rename(folder)
    return folder


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build_dir")
    parser.add_argument("toplevel")
    parser.add_argument("modules")
    parser.add_argument("seed", type=int)
    parser.add_argument("filelist")
    parser.add_argument("params", nargs="*")
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--obj", help="model folder, shared by runs of one build")
    parser.add_argument("--skip-build", action="store_true", help="the model in --obj is built")
    args = parser.parse_args()

    sources, incdirs = read_filelist(args.filelist)
    params = dict(p.split("=", 1) for p in args.params)
    build_args = ["--assert", "--x-assign", "unique", "--x-initial", "unique",
                  "-Wno-fatal", "-Wno-lint", "-Wno-style", "-O2"]
    make_flags = []
    if args.coverage:
        build_args += ["--coverage-line", "--coverage-user"]
        # The coverage build of the chained test has one very large generated
        # function, which the C++ compiler takes about 20 minutes over at -Os
        # and seconds at -O1. Only the per-cycle files get -O1. The start-up
        # files, which register every coverage point, stay unoptimized, since
        # -O1 makes them compile ten to forty times slower.
        make_flags.append("OPT_FAST=-O1")
    build_dir = Path(args.build_dir).resolve()
    obj_dir = Path(args.obj).resolve() if args.obj else build_dir / "obj"
    os.environ["PYTHONPATH"] = f"{ROOT / 'dv'}:{ROOT / 'dv' / 'model'}:{ROOT / 'dv' / 'unit'}:{ROOT / 'dv' / 'top'}:" + os.environ.get("PYTHONPATH", "")
    os.environ["RJEC_SIMULATOR"] = "verilator"
    # The runner passes its own sys.path to the simulation as PYTHONPATH.
    sys.path[:0] = [str(ROOT / folder) for folder in ("dv", "dv/model", "dv/unit", "dv/top")]
    runner = get_runner("verilator")
    if not args.skip_build:
        # SHARED RUNTIME
        # The model compiles none of the runtime itself and links the shared objects instead.
        # A model linked against an older runtime is linked again.
        shared = runtime(build_args, make_flags)
        objects = [shared / name for name in (shared / "objects.txt").read_text().split()]
        binary = obj_dir / args.toplevel
        if binary.exists() and binary.stat().st_mtime < (shared / "objects.txt").stat().st_mtime:
            binary.unlink()
        os.environ["MAKEFLAGS"] = " ".join(make_flags + ["VM_GLOBAL_FAST=", "VM_GLOBAL_SLOW="])
        os.environ["USER_LDLIBS"] = " ".join(map(str, objects))

        runner.build(sources=sources, includes=incdirs, hdl_toplevel=args.toplevel,
                     parameters=params, build_dir=obj_dir, build_args=build_args,
                     timescale=TIMESCALE, waves=False)
        if make_variables(obj_dir) != make_variables(shared):
            binary.unlink(missing_ok=True)
            raise SystemExit(f"{obj_dir} was verilated with other runtime settings than {shared}")
    runner.test(hdl_toplevel=args.toplevel, hdl_toplevel_lang="verilog", test_module=args.modules,
                build_dir=obj_dir, test_dir=build_dir,
                results_xml=str(build_dir / "results.xml"), seed=args.seed,
                plusargs=[f"+verilator+seed+{args.seed}", "+verilator+rand+reset+2"])
    return 0


if __name__ == "__main__":
    sys.exit(main())
