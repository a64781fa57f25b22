#!/usr/bin/env python3
# ============================================================================
# run.py : apply each mutant to a copy and run the test that must catch it
# ============================================================================
"""Usage: run.py TABLE [ID ...]

Each distinct catching bench and testcase of the selected rows first runs on
an unchanged copy of the tree under build/mutants/base-TEST and must pass
there. Each row's fault is then applied to a copy under build/mutants/ID and
its catching bench is run there. A mutant is killed only when the bench builds
and at least one of its tests fails. A row whose copy does not build, or
whose bench did not pass its baseline, is reported, never counted as killed.
A waived row must give its reason, and more than two waived rows fail the
run.
"""

import concurrent.futures
import os
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
COPY_ITEMS = ("rtl", "dv", "sw", "Makefile")
WALL_LIMIT_SECONDS = 1800
MAX_WAIVED = 2


def load(table):
    rows = []
    for line in table.read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        ident, file_name, number, kind, old, new, test = line.split("\t")
        rows.append(dict(id=ident, file=file_name, line=int(number), kind=kind, old=old,
                         new=new, test=test))
    return rows


def copy_tree(name):
    copy = ROOT / "build" / "mutants" / name
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for item in COPY_ITEMS:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, copy / item, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy(source, copy / item)
    return copy


def prepare(row):
    copy = copy_tree(row["id"])
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    current = lines[row["line"] - 1]
    if current.split() != row["old"].split():
        raise ValueError(f"{row['id']}: line {row['line']} of {row['file']} no longer reads "
                         f"'{row['old']}'")
    indent = current[:len(current) - len(current.lstrip())]
    lines[row["line"] - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return copy


def simulate(copy, test):
    bench, _, testcase = test.partition(":")
    command = ["make", "--no-print-directory", "-C", str(copy), bench, "TEST_DIR=build/mutant",
               "RTL_COVERAGE=0"]
    if testcase:
        command.append(f"TESTCASE={testcase}")
    try:
        result = subprocess.run(command, capture_output=True, text=True,
                                timeout=WALL_LIMIT_SECONDS, env=dict(os.environ, SIM_JOBS="1"))
    except subprocess.TimeoutExpired:
        return "timeout", "wall-clock limit, not a kill"
    (copy / "mutant.log").write_text(result.stdout + result.stderr)
    cases = [case for path in (copy / "build" / "mutant").rglob("results.xml")
             for case in ElementTree.parse(path).iter("testcase")]
    if not cases:
        return "no-build", "bench did not build or run"
    failed = [case.get("name") for case in cases
              if case.find("failure") is not None or case.find("error") is not None]
    if failed:
        return "failed", ", ".join(failed)
    if result.returncode:
        return "error", f"make exited with {result.returncode} and no test failed"
    return "passed", ""


def baseline(test):
    copy = copy_tree("base-" + test.replace(":", "-"))
    return simulate(copy, test)


def run(row, baselines):
    if row["test"].startswith("waived"):
        if not row["test"].partition(":")[2].strip():
            return row["id"], "stale", "waived without a reason"
        return row["id"], "waived", row["test"]
    if not row["test"].startswith("eqy:") and baselines[row["test"]].result()[0] != "passed":
        return row["id"], "unchecked", f"{row['test']} did not pass its baseline"
    try:
        copy = prepare(row)
    except ValueError as error:
        return row["id"], "stale", str(error)
    if row["test"].startswith("eqy:"):
        return prove_equivalent(row, copy)
    outcome, detail = simulate(copy, row["test"])
    if outcome == "failed":
        return row["id"], "killed", detail
    if outcome == "passed":
        return row["id"], "survived", row["test"]
    return row["id"], outcome, detail


def prove_equivalent(row, copy):
    script = (ROOT / row["test"][len("eqy:"):]).read_text()
    script = script.replace("GOLD/", f"{ROOT / 'rtl'}/").replace("GATE/", f"{copy / 'rtl'}/")
    (copy / "mutant.eqy").write_text(script)
    try:
        # Partitions of one proof are independent, so they take every core
        jobs = str(os.cpu_count() or 1)
        result = subprocess.run(["eqy", "-f", "-j", jobs, "-d", str(copy / "eqy"),
                                 str(copy / "mutant.eqy")],
                                capture_output=True, text=True, timeout=WALL_LIMIT_SECONDS)
    except subprocess.TimeoutExpired:
        return row["id"], "timeout", "equivalence check did not finish"
    (copy / "mutant.log").write_text(result.stdout + result.stderr)
    if result.returncode == 0 and "DONE (PASS" in result.stdout:
        return row["id"], "equivalent", "proved by eqy"
    return row["id"], "survived", "equivalence not proved"


def main():
    table = Path(sys.argv[1])
    wanted = set(sys.argv[2:])
    rows = [row for row in load(table) if not wanted or row["id"] in wanted]
    tests = sorted({row["test"] for row in rows if not row["test"].startswith(("waived", "eqy:"))})

    # A mutant blocks its worker until its bench's baseline ends. The baselines are queued first,
    # so each one already has a worker by then.
    workers = int(os.environ.get("MUTANT_JOBS", str(os.cpu_count() or 4)))
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        baselines = {test: pool.submit(baseline, test) for test in tests}
        outcomes = list(pool.map(lambda row: run(row, baselines), rows))

    broken = 0
    for test, future in baselines.items():
        outcome, detail = future.result()
        print(f"base  {outcome:9s} {test}" + (f" ({detail})" if detail else ""))
        broken += outcome != "passed"
    bad = 0
    for ident, outcome, detail in outcomes:
        print(f"{ident:5s} {outcome:9s} {detail}")
        bad += outcome in ("survived", "no-build", "error", "stale", "timeout", "unchecked")
    def count(name):
        return sum(1 for _, outcome, _ in outcomes if outcome == name)
    print(f"{count('killed')} killed, {count('equivalent')} proved equivalent, "
          f"{bad} not killed, {count('waived')} waived, "
          f"{len(tests) - broken} of {len(tests)} baselines passed")
    if count("waived") > MAX_WAIVED:
        print(f"{count('waived')} rows waived, at most {MAX_WAIVED} may be")
        return 1
    return 1 if bad or broken else 0


if __name__ == "__main__":
    sys.exit(main())
