#!/usr/bin/env python3
# ============================================================================
# sim.py : build and run one cocotb testbench on Verilator
# ============================================================================
"""Usage: sim.py --top TOP --sources FILE... --tests MODULE... --build DIR"""

import argparse
import os
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parent.parent


def expand(sources):
    files = []
    for source in sources:
        path = ROOT / source
        if path.suffix == ".f":
            for line in path.read_text().splitlines():
                line = line.split("//")[0].strip()
                if line:
                    files.append(ROOT / line)
        else:
            files.append(path)
    return files


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--sources", nargs="+", required=True)
    parser.add_argument("--tests", nargs="+", required=True)
    parser.add_argument("--testcase", nargs="*", default=None)
    parser.add_argument("--build", required=True)
    parser.add_argument("--define", nargs="*", default=[])
    parser.add_argument("--seed", default="1")
    parser.add_argument("--plusargs", nargs="*", default=[])
    parser.add_argument("--waves", action="store_true")
    args = parser.parse_args()

    build_dir = ROOT / args.build
    defines = dict(item.split("=", 1) if "=" in item else (item, 1) for item in args.define)
    runner = get_runner("verilator")
    runner.build(
        sources=expand(args.sources),
        hdl_toplevel=args.top,
        build_dir=build_dir,
        defines=defines,
        build_args=[
            "--assert",
            "-Wno-fatal",
            "-Wno-lint",
            "-Wno-style",
            "--x-assign", "unique",
            "--x-initial", "unique",
            "-j", os.environ.get("SIM_JOBS", "2"),
        ],
        timescale=("1ns", "1ps"),
        waves=args.waves,
    )

    test_dirs = sorted({str(ROOT / Path(t).parent) for t in args.tests})
    modules = [Path(t).stem for t in args.tests]
    os.environ["PYTHONPATH"] = os.pathsep.join(
        test_dirs + [str(ROOT / "dv")] + [os.environ.get("PYTHONPATH", "")])
    sys.path[:0] = test_dirs + [str(ROOT / "dv")]
    results = runner.test(
        test_module=modules,
        hdl_toplevel=args.top,
        testcase=args.testcase or None,
        build_dir=build_dir,
        test_dir=build_dir,
        seed=args.seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{args.seed}"] + args.plusargs,
        extra_env={"PYTHONPATH": os.environ["PYTHONPATH"]},
        waves=args.waves,
    )

    tree = ElementTree.parse(results)
    cases = tree.findall(".//testcase")
    failed = [c for c in cases if c.find("failure") is not None or c.find("error") is not None]
    if not cases:
        print("sim.py: no test ran")
        return 1
    print(f"sim.py: {args.top}: {len(cases) - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
