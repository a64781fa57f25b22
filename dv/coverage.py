#!/usr/bin/env python3
# ============================================================================
# coverage.py : merge, waive and check the RTL coverage of the benches
# ============================================================================
"""Usage: coverage.py BUILD_DIR WAIVERS MIN_PERCENT BENCH_DIR..."""

import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
FIELD = "\x01"
VALUE = "\x02"
SUMMARY_LINE = re.compile(r"^    (\w+)\s*: +([\d.]+)% \( *(\d+)/ *(\d+)\)$")


def read_points(path):
    points = []
    for line in path.read_text().splitlines():
        if line.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise ValueError(f"{path}: unparsed line: {line!r}")
        fields = [item.split(VALUE, 1) for item in match.group(1).split(FIELD)[1:]]
        points.append((fields, int(match.group(2))))
    return points


def read_waivers(path):
    waivers = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = line.split("\t")
        if len(parts) != 4 or not parts[3].strip():
            raise ValueError(f"{path}:{number}: need file, line, text and reason")
        file_name, line_number, text, _ = parts
        source = (ROOT / file_name).read_text().splitlines()
        if int(line_number) > len(source) or source[int(line_number) - 1].split() != text.split():
            raise ValueError(f"{path}:{number}: line {line_number} of {file_name} no longer "
                             f"reads '{text}'")
        waivers[(file_name, line_number)] = 0
    return waivers


def report(merged):
    result = subprocess.run(["verilator_coverage", "--report", "summary,hier", str(merged)],
                            capture_output=True, text=True, check=True)
    lines = result.stdout.splitlines()
    start = lines.index("Design Unit Coverage Summary:") + 1
    units = {}
    unit = None
    for line in lines[start:]:
        match = SUMMARY_LINE.match(line)
        if match:
            units[unit][match.group(1)] = (int(match.group(3)), int(match.group(4)))
        elif re.fullmatch(r"  (\w+)", line):
            unit = line.strip()
            units[unit] = {}
        else:
            raise ValueError(f"unparsed report line: {line!r}")
    return units


def main():
    build, waiver_file, minimum = Path(sys.argv[1]), Path(sys.argv[2]), float(sys.argv[3])
    output = build / "coverage"
    output.mkdir(parents=True, exist_ok=True)

    # Data files of every bench
    files = [build / name / "coverage.dat" for name in sys.argv[4:]]
    missing = [str(path) for path in files if not path.exists()]
    if missing:
        print("coverage: missing data files:", *missing, sep="\n  ")
        return 1
    subprocess.run(["verilator_coverage", "--write", str(output / "all.dat"), *map(str, files)],
                   check=True)

    # RTL points only, one per source location whatever the instance or parameters
    waivers = read_waivers(waiver_file)
    merged = defaultdict(int)
    for fields, count in read_points(output / "all.dat"):
        values = dict(fields)
        path = Path(values["f"]).resolve()
        if not path.is_relative_to(ROOT / "rtl"):
            continue
        file_name = str(path.relative_to(ROOT))
        waiver = (file_name, values["l"])
        if waiver in waivers and values["t"] in ("line", "branch"):
            waivers[waiver] += 1
            continue
        unit = path.stem
        renamed = dict(f=file_name, page=f"v_{values['t']}/{unit}",
                       h=f"{unit}.{values['o']}" if values["t"] == "user" else unit)
        fields = [(key, renamed.get(key, value)) for key, value in fields]
        merged[FIELD + FIELD.join(key + VALUE + value for key, value in fields)] += count
    unused = [f"{name}:{line}" for (name, line), hits in waivers.items() if not hits]
    if unused:
        print("coverage: waivers that match no point:", *unused, sep="\n  ")
        return 1
    rtl = output / "rtl.dat"
    rtl.write_text("# SystemC::Coverage-3\n" +
                   "".join(f"C '{key}' {count}\n" for key, count in sorted(merged.items())))
    subprocess.run(["verilator_coverage", "--annotate", str(output / "annotated"), str(rtl)],
                   check=True, capture_output=True)

    # Every listed file with procedural code has been simulated
    units = report(rtl)
    listed = [line.split("//")[0].strip() for line in (ROOT / "rtl/chb.f").read_text().splitlines()]
    unseen = [name for name in listed if name and Path(name).stem not in units
              and re.search(r"\balways", (ROOT / name).read_text())]
    if unseen:
        print("coverage: no data from", *unseen, sep="\n  ")
        return 1

    # Lines and branches per file
    points = [(dict(item.split(VALUE, 1) for item in key.split(FIELD)[1:]), count)
              for key, count in merged.items()]
    unhit = defaultdict(list)
    for values, count in points:
        if not count and values["t"] != "user":
            unhit[values["f"]].append((int(values["l"]), values["t"], values["o"]))
    failed = []
    totals = defaultdict(lambda: [0, 0])
    print(f"{'File':28s} {'Lines':>16s} {'Branches':>16s}")
    for unit, kinds in sorted(units.items()):
        cells = []
        for kind in ("line", "branch"):
            hit, total = kinds.get(kind, (0, 0))
            totals[kind][0] += hit
            totals[kind][1] += total
            share = 100.0 * hit / total if total else 100.0
            cells.append(f"{share:6.1f}% {hit:4d}/{total:<4d}" if total else f"{'-':>16s}")
            if share < minimum:
                failed.append(f"{unit} {kind}")
        print(f"{unit + '.sv':28s} {cells[0]:>16s} {cells[1]:>16s}")
        for line, kind, detail in sorted(unhit[f"rtl/{unit}.sv"]):
            print(f"    unhit {kind} {line} ({detail})")

    print(f"{'Total':28s}", *(f"{100.0 * hit / total:6.1f}% {hit:4d}/{total:<4d}"
                                for hit, total in totals.values()))

    # Cover points
    covers = [(values, count) for values, count in points if values["t"] == "user"]
    if not covers:
        print("coverage: no cover point found")
        return 1
    for values, count in sorted(covers, key=lambda item: (item[0]["f"], int(item[0]["l"]))):
        print(f"  cover {values['f']}:{values['l']} {values['o']}: {count}")
        if not count:
            failed.append(f"cover {values['o']} never hit")

    for item in failed:
        print(f"  FAILED: {item}")
    print(f"coverage: {len(failed)} below {minimum:g}% or never hit, "
          f"annotated sources in {output / 'annotated'}")
    return 1 if failed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except KeyError as error:
        print(f"coverage: a point has no field {error}")
        sys.exit(1)
    except (ValueError, subprocess.CalledProcessError) as error:
        print(f"coverage: {error}")
        sys.exit(1)
