"""Runs one cocotb test module on Verilator, from random initial state with assertions on."""
import argparse
import os
import sys
from pathlib import Path

from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parent.parent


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
    if args.coverage:
        build_args += ["--coverage-line", "--coverage-user"]
        # The coverage build of the chained test has one very large generated
        # function, which the C++ compiler takes about 20 minutes over at -Os
        # and seconds at -O1. Only the per-cycle files get -O1. The start-up
        # files, which register every coverage point, stay unoptimized, since
        # -O1 makes them compile ten to forty times slower.
        os.environ["MAKEFLAGS"] = "OPT_FAST=-O1"
    build_dir = Path(args.build_dir).resolve()
    obj_dir = Path(args.obj).resolve() if args.obj else build_dir / "obj"
    os.environ["PYTHONPATH"] = f"{ROOT / 'dv'}:{ROOT / 'dv' / 'model'}:{ROOT / 'dv' / 'unit'}:{ROOT / 'dv' / 'top'}:" + os.environ.get("PYTHONPATH", "")
    os.environ["RJEC_SIMULATOR"] = "verilator"
    # The runner passes its own sys.path to the simulation as PYTHONPATH.
    sys.path[:0] = [str(ROOT / folder) for folder in ("dv", "dv/model", "dv/unit", "dv/top")]
    runner = get_runner("verilator")
    if not args.skip_build:
        runner.build(sources=sources, includes=incdirs, hdl_toplevel=args.toplevel,
                     parameters=params, build_dir=obj_dir, build_args=build_args,
                     timescale=("1ns", "1ps"), waves=False)
    runner.test(hdl_toplevel=args.toplevel, hdl_toplevel_lang="verilog", test_module=args.modules,
                build_dir=obj_dir, test_dir=build_dir,
                results_xml=str(build_dir / "results.xml"), seed=args.seed,
                plusargs=[f"+verilator+seed+{args.seed}", "+verilator+rand+reset+2"])
    return 0


if __name__ == "__main__":
    sys.exit(main())
