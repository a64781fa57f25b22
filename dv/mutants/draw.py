#!/usr/bin/env python3
# ============================================================================
# draw.py : draw one-line RTL faults for the mutant table
# ============================================================================
"""Usage: draw.py [--changed-since REV] COUNT TABLE [FILE ...]
       draw.py --relocate TABLE

Draws COUNT new lines with shuf from a fixed random source, half from control
logic and half from datapath logic, picks each one's fault from a fixed list of
operators and appends the rows to TABLE. When one kind has too few lines, the
other kind makes up the count. Earlier rows are kept as they are.
Given FILEs, lines are drawn from those RTL files only.

--changed-since draws only from the lines that git diff -U0 REV shows as added
or changed in the working tree.

--relocate follows rows whose line has moved: a row whose line no longer
reads its old text, and whose old text appears exactly once in its file
(spacing aside, so a reformatted line still counts),
takes that line number, and a row whose text is gone
(or is no longer unique) leaves the table and is listed.
"""

import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
SEED_MUTANT_DRAW = "chambal-mutant-draw"

SKIP_FILES = {"chb_pkg.sv", "chb_top.sv", "chb_sync.sv", "chb_reset_sync.sv",
              "chb_clock_gate.sv"}

# Fixed operator list, tried in this order on each drawn line
CONTROL_FAULTS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?=\s*[^<])", "<"),
    (r">=", ">"),
    (r"(?<![<-])<(?![<=])", "<="),
    (r"(?<![->])>(?![>=])", ">="),
    (r"if \(!", "if ("),
    (r"if \(", "if (!"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
]
DATA_FAULTS = [
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![-:>])", "+"),
    (r">>>", ">>"),
    (r"<<", ">>"),
    (r">>", "<<"),
    (r"(?<![&])&(?![&])", "|"),
    (r"(?<![|])\|(?![|])", "&"),
    (r"\^", "&"),
    (r"1'b1", "1'b0"),
    (r"'1\b", "'0"),
]

CONTROL_HINT = re.compile(r"\bif \(|==|!=|&&|\|\||\bstate\b|_valid|_ready|_req\b")
DATA_HINT = re.compile(r"(?<![<=!>])[-+^](?!=)|<<|>>")
STATEMENT = re.compile(r"(<=|=)\s*.*;|\bif \(")


HUNK = re.compile(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@")


def changed_lines(revision, path):
    """Line numbers that git diff -U0 shows as added or changed since revision."""
    result = subprocess.run(["git", "-C", str(ROOT), "diff", "-U0", revision, "--",
                             str(path.relative_to(ROOT))],
                            capture_output=True, text=True, check=True)
    numbers = set()
    for line in result.stdout.splitlines():
        match = HUNK.match(line)
        if match:
            first, count = int(match.group(1)), int(match.group(2) or 1)
            numbers.update(range(first, first + count))
    return numbers


def candidate_lines(only=(), since=None):
    control, data = [], []
    for path in sorted((ROOT / "rtl").glob("chb_*.sv")):
        if path.name in SKIP_FILES or "table" in path.name:
            continue
        if only and path.name not in only:
            continue
        changed = changed_lines(since, path) if since else None
        in_assertions = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            stripped = text.strip()
            if stripped.startswith("`ifndef SYNTHESIS"):
                in_assertions = True
            if in_assertions:
                if stripped.startswith("`endif"):
                    in_assertions = False
                continue
            if changed is not None and number not in changed:
                continue
            if stripped.startswith("//") or not STATEMENT.search(stripped):
                continue
            if any(word in stripped for word in ("localparam", "parameter", "assert", "rst_n")):
                continue
            key = f"{path.relative_to(ROOT)}:{number}"
            if CONTROL_HINT.search(stripped) and pick_fault(stripped, CONTROL_FAULTS):
                control.append(key)
            elif DATA_HINT.search(stripped) and pick_fault(stripped, DATA_FAULTS):
                data.append(key)
    return control, data


NONBLOCKING = re.compile(r"^\s*[\w.\[\]:'+\-*() ]+?\s(<=)\s")


def searchable(code):
    """Blank out index and width expressions and the non-blocking operator."""
    masked, depth = [], 0
    for char in code:
        depth += char == "["
        masked.append(" " if depth else char)
        depth -= char == "]"
    match = NONBLOCKING.match(code)
    if match:
        masked[match.start(1):match.end(1)] = "  "
    return "".join(masked)


def pick_fault(text, faults):
    code = text.split("//")[0]
    masked = searchable(code)
    for pattern, replacement in faults:
        match = re.search(pattern, masked)
        if match:
            return text[:match.start()] + replacement + text[match.end():]
    return None


def shuffle(items, salt):
    with tempfile.NamedTemporaryFile("wb") as source:
        source.write((SEED_MUTANT_DRAW + salt).encode() * 4096)
        source.flush()
        result = subprocess.run(["shuf", f"--random-source={source.name}"],
                                input="\n".join(items), capture_output=True, text=True,
                                check=True)
    return result.stdout.split()


def relocate(table):
    kept, gone = [], []
    for line in table.read_text().splitlines():
        if not line or line.startswith("#"):
            kept.append(line)
            continue
        fields = line.split("\t")
        source = (ROOT / fields[1]).read_text().splitlines()
        number = int(fields[2])
        if number <= len(source) and source[number - 1].split() == fields[4].split():
            kept.append(line)
            continue
        hits = [number for number, text in enumerate(source, start=1)
                if text.split() == fields[4].split()]
        if len(hits) == 1:
            fields[2] = str(hits[0])
            kept.append("\t".join(fields))
        else:
            gone.append(fields[0])
    table.write_text("\n".join(kept) + "\n")
    for ident in gone:
        print(f"{ident}: line gone, row leaves the table")


def main():
    arguments = sys.argv[1:]
    if arguments[0] == "--relocate":
        relocate(Path(arguments[1]))
        return
    since = None
    if arguments[0] == "--changed-since":
        since, arguments = arguments[1], arguments[2:]
    count, table = int(arguments[0]), Path(arguments[1])
    only = {Path(name).name for name in arguments[2:]}
    rows = [line for line in table.read_text().splitlines()] if table.exists() else []
    taken = {tuple(line.split("\t")[1:3]) for line in rows if line and not line.startswith("#")}
    next_id = 1 + max((int(line.split("\t")[0][1:]) for line in rows
                       if line and not line.startswith("#")), default=0)

    control, data = candidate_lines(only, since)
    picks = {}
    for kind, pool in (("control", control), ("data", data)):
        picks[kind] = [key for key in shuffle(pool, kind) if tuple(key.split(":")) not in taken]
    wanted = {"control": count // 2, "data": count // 2}
    for kind, other in (("control", "data"), ("data", "control")):
        wanted[other] += max(0, wanted[kind] - len(picks[kind]))
    drawn = []
    for kind, faults in (("control", CONTROL_FAULTS), ("data", DATA_FAULTS)):
        drawn += [(kind, key, faults) for key in picks[kind][:wanted[kind]]]

    if not rows:
        rows = ["# Deliberate test bugs: one-line RTL faults applied to a copy of rtl/, never to",
                "# the product. Columns: id, file, line, class, old text, new text, test that",
                "# must catch it (make target of a testbench, or waived with a reason)."]
    for kind, key, faults in drawn:
        file_name, line = key.split(":")
        text = (ROOT / file_name).read_text().splitlines()[int(line) - 1]
        rows.append("\t".join([f"M{next_id:02d}", file_name, line, kind, text.strip(),
                               pick_fault(text, faults).strip(), "-"]))
        next_id += 1
    table.write_text("\n".join(rows) + "\n")


if __name__ == "__main__":
    main()
