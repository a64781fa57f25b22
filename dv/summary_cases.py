#!/usr/bin/env python3
# ============================================================================
# summary_cases.py : summary.py against hand-made result files
# ============================================================================
"""Usage: summary_cases.py"""

import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent
CASES = ROOT / "tests" / "cases" / "summary"

# Case folder, exit status, lines the output must hold
EXPECTED = {
    "known_only":      (0, ["known issue: test_soak.SoakLight"]),
    "known_and_other": (1, ["FAILED: test_soak.SoakLight",
                            "telemetry: energy counter differs from the model: once"]),
    "unlisted_kinds":  (1, ["FAILED: test_soak.SoakStorm",
                            "ordering: frequency raised before voltage: once"]),
    "unlisted_test":   (1, ["known issue: test_soak.SoakLight", "FAILED: test_soak.SoakExtra"]),
    "listed_passes":   (0, ["known issue now passes, remove it from the list: test_soak.SoakLight",
                            "known issue: test_soak.SoakStorm"]),
    "watchdog":        (1, ["FAILED: test_soak.SoakLight, no checker and kind"]),
    "plain_assertion": (1, ["FAILED: test_soak.SoakLight, no checker and kind"]),
}

# Known lines printed as unexpected would hide which line failed a run
ABSENT = {
    "known_and_other": ["      irq: IRQ_STATUS bit 7"],
    "unlisted_kinds":  ["      telemetry: droop record differs"],
}


def main():
    failed = 0
    folders = sorted(path.name for path in CASES.iterdir() if path.is_dir())
    if folders != sorted(EXPECTED):
        print(f"summary cases: folders {folders} differ from the table {sorted(EXPECTED)}")
        return 1
    for name, (status, lines) in EXPECTED.items():
        run = subprocess.run([sys.executable, str(ROOT / "summary.py"), str(CASES / name),
                              str(CASES / "known_failures.txt"), "top_soak"],
                             capture_output=True, text=True)
        output = run.stdout.splitlines()
        problems = []
        if run.returncode != status:
            problems.append(f"exit status {run.returncode}, expected {status}")
        problems += [f"no line with {text!r}" for text in lines
                     if not any(text in line for line in output)]
        problems += [f"a line with {text!r}" for text in ABSENT.get(name, [])
                     if any(line.startswith(text) for line in output)]
        print(f"  {'pass' if not problems else 'FAILED'}: {name}")
        for problem in problems:
            print(f"      {problem}")
        if problems:
            print("\n".join(f"      | {line}" for line in output + run.stderr.splitlines()))
        failed += bool(problems)
    print(f"{len(EXPECTED) - failed} of {len(EXPECTED)} summary cases pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
