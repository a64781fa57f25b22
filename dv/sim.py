#!/usr/bin/env python3
# ============================================================================
# sim.py : build and run one cocotb testbench
# ============================================================================
"""Usage: sim.py --top TOP --sources FILE... --tests MODULE... --build DIR [--simulator icarus]"""

import argparse
import os
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parent.parent


def expand(root, sources):
    files = []
    for source in sources:
        path = root / source
        if path.suffix == ".f":
            for line in path.read_text().splitlines():
                line = line.split("//")[0].strip()
                if line:
                    files.append(root / line)
        else:
            files.append(path)
    return files


VERILATOR_ARGS = [
    "--assert",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "--x-assign", "unique",
    "--x-initial", "unique",
]


def run(top, sources, tests, build, root=ROOT, testcase=None, defines=(), seed="1",
        plusargs=(), waves=False, rtl_root=None, simulator="verilator", coverage=False):
    build_dir = root / build
    coverage_file = build_dir / "coverage.dat"
    coverage_file.unlink(missing_ok=True)
    runner = get_runner(simulator)
    files = expand(Path(rtl_root) if rtl_root else root, sources)
    # The runner takes HDL files only, so Verilator control files go in as options
    controls = [str(path.resolve()) for path in files if path.suffix == ".vlt"]
    files = [path for path in files if path.suffix != ".vlt"]
    if simulator == "verilator":
        build_args = VERILATOR_ARGS + ["-j", os.environ.get("SIM_JOBS", "2")] + controls
        build_args += ["--coverage-line", "--coverage-user"] if coverage else []
        plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}", *plusargs]
    else:
        build_args = []
    runner.build(
        sources=files,
        hdl_toplevel=top,
        build_dir=build_dir,
        defines=dict(item.split("=", 1) if "=" in item else (item, 1) for item in defines),
        build_args=build_args,
        timescale=("1ns", "1ps"),
        waves=waves,
    )

    test_dirs = sorted({str(root / Path(t).parent) for t in tests})
    python_path = os.pathsep.join(test_dirs + [str(root / "dv"), os.environ.get("PYTHONPATH", "")])
    sys.path[:0] = test_dirs + [str(root / "dv")]
    results = runner.test(
        test_module=[Path(t).stem for t in tests],
        hdl_toplevel=top,
        testcase=testcase or None,
        build_dir=build_dir,
        test_dir=build_dir,
        seed=seed,
        plusargs=list(plusargs),
        extra_env={"PYTHONPATH": python_path, "CHB_ROOT": str(root)},
        waves=waves,
    )

    cases = ElementTree.parse(results).findall(".//testcase")
    failed = [c for c in cases if any(c.find(tag) is not None for tag in ("failure", "error", "skipped"))]
    if not cases:
        print(f"sim.py: {top}: no test ran")
        return 1
    print(f"sim.py: {top}: {len(cases) - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0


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
    parser.add_argument("--rtl-root", default=None, help="tree the sources are taken from")
    parser.add_argument("--simulator", default="verilator", choices=("verilator", "icarus"))
    parser.add_argument("--coverage", action="store_true")
    args = parser.parse_args()
    return run(args.top, args.sources, args.tests, args.build, testcase=args.testcase,
               defines=args.define, seed=args.seed, plusargs=args.plusargs, waves=args.waves,
               rtl_root=args.rtl_root, simulator=args.simulator, coverage=args.coverage)


if __name__ == "__main__":
    sys.exit(main())
