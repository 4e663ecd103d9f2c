#!/usr/bin/env python3
import argparse
import re
import shlex
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# UNITS
# Files under rtl/units/ go to the unit whose prefix their name starts with.
UNIT_PREFIXES = [
    ("front end", ("mkc_axi_frontend", "mkc_fe_")),
    ("ordering engine", ("mkc_order_engine", "mkc_oe_")),
    ("write tracker", ("mkc_wr_tracker", "mkc_wt_")),
    ("read tracker", ("mkc_rd_tracker", "mkc_rt_")),
    ("fabric port", ("mkc_fabric_port", "mkc_fp_")),
    ("containment", ("mkc_containment", "mkc_cu_")),
    ("registers", ("mkc_regs",)),
]
UNIT_ORDER = [name for name, _ in UNIT_PREFIXES] + ["common", "package", "top", "other", "home node"]

# The home node's coverage is printed but not held to the targets until every home unit
# runs at the home's top level, as the bridge's was.
UNGATED = {"home node"}

# Verilator marks if, else and ?: arms as branch points. A case item is a
# line point named "case", and we count it as a branch arm as well.
BRANCH_COMMENTS = {"case"}


def unit_of(path):
    name = Path(path).name
    if path.startswith("rtl/home/") or path in ("rtl/mkc_home.sv", "rtl/common/mkc_ram_1rw.sv"):
        return "home node"
    if path.startswith("rtl/common/"):
        return "common"
    if path == "rtl/mkc_iocu.sv":
        return "top"
    if path == "rtl/mkc_pkg.sv":
        return "package"
    if path.startswith("rtl/units/"):
        for unit, prefixes in UNIT_PREFIXES:
            if name.startswith(prefixes):
                return unit
    return "other"


def source_line(sources, file, line):
    if file not in sources:
        path = ROOT / file
        sources[file] = path.read_text().splitlines() if path.is_file() else []
    lines = sources[file]
    return lines[line - 1].strip() if 0 < line <= len(lines) else ""


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figure(hit, total):
    return f"{percent(hit, total):.1f}% ({hit}/{total})"


# DATA FILES
def parse_lines_field(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(part))
    return lines


def read_data(path):
    """Return a list of (fields, count); raise ValueError on a malformed file."""
    points = []
    with open(path, encoding="utf-8", errors="strict") as data:
        header = data.readline()
        if not header.startswith("# SystemC::Coverage-"):
            raise ValueError("no coverage header")
        for number, text in enumerate(data, start=2):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                raise ValueError(f"line {number} is not a coverage point")
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                key, _, value = item.partition("\x02")
                fields[key] = value
            if not {"f", "l", "t"} <= fields.keys():
                raise ValueError(f"line {number} lacks a file, line or type")
            points.append((fields, int(match.group(2))))
    return points


# EXCLUSIONS
def normalize(text):
    return " ".join(text.split())


def read_exclusions(path, failures):
    """Each line: file, then a quoted anchor, then the reason. Returns {(file, line): reason}."""
    excluded = {}
    if not path.exists():
        failures.append(f"coverage_exclusions ({path.relative_to(ROOT)} missing)")
        return excluded
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        where = f"{path.name}:{number}"
        try:
            fields = shlex.split(text)
        except ValueError as error:
            failures.append(f"coverage_exclusion {where} ({error})")
            continue
        if len(fields) < 3:
            failures.append(f"coverage_exclusion {where} (needs a file, an anchor and a reason)")
            continue
        file, anchor, reason = fields[0], normalize(fields[1]), " ".join(fields[2:])
        source = ROOT / file
        if not file.startswith("rtl/") or not source.is_file():
            failures.append(f"coverage_exclusion {where} (no RTL file {file})")
            continue
        matches = [index for index, line in enumerate(source.read_text().splitlines(), start=1)
                   if anchor in normalize(line)]
        if len(matches) != 1:
            failures.append(f"coverage_exclusion {where} (anchor found on {len(matches)} lines of {file})")
            continue
        excluded[(file, matches[0])] = reason
    return excluded


# COVER POINT NAMES
def read_cover_list(path, failures):
    if not path.exists():
        failures.append(f"cover_points_list ({path.relative_to(ROOT)} is missing, so no cover point can be checked)")
        return []
    names = []
    for text in path.read_text().splitlines():
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        name = text.split()[0]
        names.append(name[len("cover_"):] if name.startswith("cover_") else name)
    if not names:
        failures.append(f"cover_points_list ({path.relative_to(ROOT)} names no cover point)")
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, help="coverage folder written by run_tests.sh")
    parser.add_argument("--exclusions", default=str(ROOT / "dv/coverage/exclusions.list"))
    parser.add_argument("--cover-points", default=str(ROOT / "dv/coverage/cover_points.list"))
    args = parser.parse_args()
    build = Path(args.build).resolve()
    data_dir = build / "data"
    failures = []
    notes = []

    # RUNS
    runs_file = data_dir / "runs"
    if not runs_file.exists():
        print(f"FAIL coverage_data (no run list in {data_dir})")
        return 1
    runs = []
    for number, text in enumerate(runs_file.read_text().splitlines(), start=1):
        fields = text.split()
        if len(fields) != 2 or fields[1] not in ("PASS", "FAIL"):
            print(f"FAIL coverage_data (line {number} of the run list in {data_dir} is not a run and its verdict)")
            return 1
        runs.append(fields)
    if not runs:
        print(f"FAIL coverage_data (the run list in {data_dir} is empty)")
        return 1

    files = []
    points = []
    for run, verdict in runs:
        path = data_dir / f"{run}.dat"
        if not path.exists():
            if verdict == "PASS":
                failures.append(f"coverage_data_{run} (the run passed and wrote no data)")
            else:
                notes.append(f"NOTE {run} failed and wrote no coverage data, so its points are not counted")
            continue
        try:
            points.extend(read_data(path))
        except (ValueError, UnicodeDecodeError) as error:
            failures.append(f"coverage_data_{run} ({error})")
            continue
        files.append(path)
    if not files:
        failures.append("coverage_data (no data file could be read)")

    # MERGE
    # A point is hit when any instance of any run hit it. Line points merge on
    # file and source line; arms keep their column and kind, because the arms
    # of one if or ?: share a line.
    line_hit = defaultdict(bool)
    line_points = defaultdict(set)
    sources = {}
    arm_hit = defaultdict(bool)
    user_hit = defaultdict(int)
    user_seen = set()
    for fields, count in points:
        file, kind, comment = fields["f"], fields["t"], fields.get("o", "")
        if kind == "user":
            user_seen.add(comment)
            user_hit[comment] += count
            continue
        if not file.startswith("rtl/"):
            continue
        start = int(fields["l"])
        arm = (file, start, fields.get("n", ""), comment)
        if kind == "branch" or (kind == "line" and comment in BRANCH_COMMENTS):
            arm_hit[arm] |= count > 0
        for line in parse_lines_field(fields.get("S", "")):
            line_hit[(file, line)] |= count > 0
            line_points[(file, line)].add(arm)

    # EXCLUDE
    excluded = read_exclusions(Path(args.exclusions), failures)
    excluded_arms = {arm for arm in arm_hit if (arm[0], arm[1]) in excluded}
    excluded_lines = set()
    for key, arms in line_points.items():
        if all((arm[0], arm[1]) in excluded for arm in arms):
            excluded_lines.add(key)
    for (file, line), reason in sorted(excluded.items()):
        at_line = [arm for arm in excluded_arms if arm[:2] == (file, line)]
        lines = [key for key in excluded_lines if any(arm[:2] == (file, line) for arm in line_points[key])]
        if not at_line and not lines:
            failures.append(f"coverage_exclusion {file}:{line} (matches no coverage point)")
        elif any(arm_hit[arm] for arm in at_line) or any(line_hit[key] for key in lines):
            failures.append(f"coverage_exclusion {file}:{line} (hit in a run, so reachable)")

    # PER UNIT
    totals = defaultdict(lambda: [0, 0, 0, 0])
    unhit = defaultdict(list)
    for key, hit in line_hit.items():
        if key in excluded_lines:
            continue
        row = totals[unit_of(key[0])]
        row[0] += hit
        row[1] += 1
        if not hit:
            unhit[key[0]].append((key[1], "line", ""))
    for arm, hit in arm_hit.items():
        if arm in excluded_arms:
            continue
        row = totals[unit_of(arm[0])]
        row[2] += hit
        row[3] += 1
        if not hit:
            unhit[arm[0]].append((arm[1], "branch", arm[3]))

    table = [f"{'unit':<16} {'lines':>22} {'branches':>22}"]
    all_lines = [0, 0]
    all_arms = [0, 0]
    for unit in UNIT_ORDER:
        if unit not in totals:
            continue
        lines_hit, lines, arms_hit, arms = totals[unit]
        if unit in UNGATED:
            continue
        table.append(f"{unit:<16} {figure(lines_hit, lines):>22} {figure(arms_hit, arms):>22}")
        all_lines[0] += lines_hit
        all_lines[1] += lines
        all_arms[0] += arms_hit
        all_arms[1] += arms
    table.append(f"{'total':<16} {figure(*all_lines):>22} {figure(*all_arms):>22}")
    for unit in UNIT_ORDER:
        if unit in UNGATED and unit in totals:
            lines_hit, lines, arms_hit, arms = totals[unit]
            table.append(f"{unit:<16} {figure(lines_hit, lines):>22} {figure(arms_hit, arms):>22}"
                         "  (not in the total)")
    table.append(f"{len(files)} data files, {len(excluded)} exclusions")
    print("\n".join(table + notes))

    # UNHIT LISTS
    with open(build / "unhit.txt", "w") as listing:
        listing.write("\n".join(table) + "\n\n")
        for unit in UNIT_ORDER:
            files_of_unit = sorted(file for file in unhit if unit_of(file) == unit)
            if not files_of_unit:
                continue
            listing.write(f"{unit}\n")
            for file in files_of_unit:
                for line, kind, comment in sorted(unhit[file]):
                    text = source_line(sources, file, line)
                    arm = f" {comment}" if comment else ""
                    listing.write(f"  {file}:{line} {kind}{arm}: {text}\n")
    print(f"unhit lines and branches: {build / 'unhit.txt'}")

    # ANNOTATION
    merged = build / "merged.dat"
    annotated = build / "annotated"
    if files:
        commands = [
            ["verilator_coverage", "--write", str(merged)] + [str(path) for path in files],
            ["verilator_coverage", "--annotate", str(annotated), "--annotate-min", "1", str(merged)],
        ]
        try:
            for command in commands:
                result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
                if result.returncode != 0:
                    message = (result.stderr.strip().splitlines() or ["no message"])[-1]
                    raise OSError(f"{command[1]} failed: {message}")
            print(f"annotated sources: {annotated}")
        except OSError as error:
            failures.append(f"coverage_annotate ({error})")

    # VERDICTS
    lines_ok = all_lines[1] > 0 and percent(*all_lines) >= LINE_TARGET
    arms_ok = all_arms[1] > 0 and percent(*all_arms) >= BRANCH_TARGET
    print(f"{'PASS' if lines_ok else 'FAIL'} coverage_lines {figure(*all_lines)}")
    print(f"{'PASS' if arms_ok else 'FAIL'} coverage_branches {figure(*all_arms)}")

    covers_ok = True
    for name in read_cover_list(Path(args.cover_points), failures):
        labels = [label for label in (f"cover_{name}", name) if label in user_seen]
        if any(user_hit[label] > 0 for label in labels):
            print(f"PASS cover_{name}")
        else:
            print(f"FAIL cover_{name} ({'not hit' if labels else 'not in the coverage data'})")
            covers_ok = False

    for failure in failures:
        print(f"FAIL {failure}")
    return 0 if lines_ok and arms_ok and covers_ok and not failures else 1


if __name__ == "__main__":
    sys.exit(main())
