#!/usr/bin/env python3
# ============================================================================
# summary.py : totals of all cocotb result files, known failures apart
# ============================================================================
"""Usage: summary.py BUILD_DIR KNOWN_FAILURES_FILE BENCH_DIR..."""

import re
import sys
import xml.etree.ElementTree as ElementTree
from dataclasses import dataclass
from pathlib import Path

FAILURE_LINE = re.compile(r"(?P<checker>[a-z][a-z0-9_]*): (?P<kind>[^:]+?): (?P<detail>.*)")
FIELD_SEPARATOR = " | "


@dataclass
class Entry:
    test: str
    checker: str
    kind: str
    reason: str
    pattern: re.Pattern = None
    seen: int = 0

    def matches(self, checker, kind, detail):
        if checker != self.checker:
            return False
        if self.pattern is not None:
            return self.pattern.fullmatch(f"{kind}: {detail}") is not None
        return kind == self.kind

    def __str__(self):
        return FIELD_SEPARATOR.join((self.test, self.checker, self.kind))


def read_known(path):
    """Entries of the known-failure file by test. A malformed line stops the summary."""
    known = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split(FIELD_SEPARATOR, 3)]
        if len(fields) != 4 or not all(fields):
            raise ValueError(f"{path}:{number}: expected 'test | checker | kind | reason': {line}")
        test, checker, kind, reason = fields
        pattern = re.compile(kind[3:]) if kind.startswith("re:") else None
        known.setdefault(test, []).append(Entry(test, checker, kind, reason, pattern))
    return known


def failure_lines(case):
    """Failure lines of a failed test, or None when its failure is not an assertion made of
    `checker: kind: detail` lines (a crash, a time-out, the watchdog or a plain assertion)."""
    failure = case.find("failure")
    if failure is None or failure.get("type") != "AssertionError":
        return None
    lines = [line.strip() for line in (failure.get("message") or "").splitlines() if line.strip()]
    parsed = [FAILURE_LINE.fullmatch(line) for line in lines]
    if not parsed or not all(parsed):
        return None
    return parsed


def judge(name, case, entries):
    """Print the failure of a test. Returns True when every failure line is a listed kind, None
    when no failure line can be read, and False otherwise."""
    parsed = failure_lines(case)
    if parsed is None:
        element = next(case.find(tag) for tag in ("failure", "error", "skipped")
                       if case.find(tag) is not None)
        message = element.get("message") or element.tag
        print(f"  FAILED: {name}, no checker and kind can be read from its failure:")
        for line in message.splitlines()[:10]:
            print(f"      {line}")
        return None
    unknown = []
    for match in parsed:
        found = [entry for entry in entries if entry.matches(*match.group("checker", "kind", "detail"))]
        for entry in found:
            entry.seen += 1
        if not found:
            unknown.append(match.group(0))
    if unknown or not entries:
        print(f"  FAILED: {name}")
        for line in unknown:
            print(f"      {line}")
        return False
    print(f"  known issue: {name}")
    for match in parsed:
        print(f"      {match.group(0)}")
    return True


def main():
    build, known_file = Path(sys.argv[1]), Path(sys.argv[2])
    known = read_known(known_file)

    passed, failed, unexpected, unread = [], [], [], []
    missing = [name for name in sys.argv[3:] if not (build / name / "results.xml").exists()]
    for name in missing:
        print(f"  FAILED: bench {name} did not build or run")
    for results in sorted(build.rglob("results.xml")):
        cases = list(ElementTree.parse(results).iter("testcase"))
        if not cases:
            print(f"  FAILED: bench {results.parent.name} ran no test")
            missing.append(results.parent.name)
        for case in cases:
            name = f"{case.get('classname')}.{case.get('name')}"
            # A skipped test did not run, so it counts as a failure
            if any(case.find(tag) is not None for tag in ("failure", "error", "skipped")):
                failed.append(name)
                verdict = judge(name, case, known.get(name, []))
                if not verdict:
                    unexpected.append(name)
                if verdict is None:
                    unread.append(name)
            else:
                passed.append(name)

    for name, entries in known.items():
        if name in passed:
            print(f"  known issue now passes, remove it from the list: {name}")
        elif name in failed and name not in unread:
            for entry in entries:
                if not entry.seen:
                    print(f"  known kind not seen, remove it from the list: {entry}")
    if not passed and not failed:
        print("no test ran")
        return 1
    # The count line stands alone, in the form CI reads as the closing line of a run
    print(f"known issues among the failed: {len(failed) - len(unexpected)}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if unexpected or missing else 0


if __name__ == "__main__":
    sys.exit(main())
