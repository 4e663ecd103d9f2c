import re
import sys
from collections import Counter
from pathlib import Path

UNITS = [
    "u_frontend",
    "u_order_engine",
    "u_wr_tracker",
    "u_rd_tracker",
    "u_fabric_port",
    "u_containment",
    "u_regs",
]
CORNERS = ["WC", "BC"]
SLACKS = ["setup_wns", "setup_tns", "hold_wns", "hold_tns"]
REQUIRED = ["period_ps", "cells", "area_um2", "flops", "latches"] + [
    f"{slack} {corner}" for corner in CORNERS for slack in SLACKS
] + ["setup_failing_endpoints WC", "hold_failing_endpoints BC"]
STEP_LOGS = ["1_1_yosys_canonicalize.log", "1_2_yosys.log", "1_synth.log"]

# OpenSTA gives 1e30 when nothing is constrained, which counts as no figure.
NO_FIGURE = 1e20


def unit_of(pin):
    match = re.match(r"\\?(u_[A-Za-z0-9_]+)[./\\]", pin)
    return match.group(1) if match else "top"


def read_summary(path):
    values = {}
    macros = {}
    paths = []
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "path" and len(words) == 6:
            paths.append(words[1:])
        elif words[0] == "macro" and len(words) == 3:
            macros[words[1]] = words[2]
        elif len(words) == 3:
            values[f"{words[0]} {words[1]}"] = words[2]
        elif len(words) == 2:
            values[words[0]] = words[1]
    return values, macros, paths


def seconds(text):
    parts = [float(part) for part in text.split(":")]
    total = 0.0
    for part in parts:
        total = total * 60 + part
    return total


def run_time(logs):
    total = 0.0
    peak = 0
    for name in STEP_LOGS:
        log = logs / name
        if not log.exists():
            return None
        for match in re.finditer(r"Elapsed time: (\S+)\[h:\]min:sec.*Peak memory: (\d+)KB",
                                 log.read_text(errors="replace")):
            total += seconds(match.group(1))
            peak = max(peak, int(match.group(2)))
    return total, peak


def print_paths(title, paths):
    print(title)
    for unit in UNITS + ["top"]:
        rows = [row for row in paths if unit_of(row[4]) == unit]
        if not rows:
            continue
        print(f"  {unit}")
        for _, _, slack, start, end in rows:
            print(f"    {float(slack) / 1000:8.3f} ns  {start}  ->  {end}")


def main():
    reports = Path(sys.argv[1])
    logs = Path(sys.argv[2])
    summary = reports / "synth_summary.txt"
    if not summary.exists():
        print(f"FAIL synth: {summary} is missing")
        return 1

    values, macros, paths = read_summary(summary)
    missing = []
    for key in REQUIRED:
        try:
            if abs(float(values[key])) >= NO_FIGURE:
                missing.append(key)
        except (KeyError, ValueError):
            missing.append(key)
    setup_paths = [row for row in paths if row[0] == "setup"]
    hold_paths = [row for row in paths if row[0] == "hold"]
    if not setup_paths:
        missing.append("setup paths")
    if not hold_paths:
        missing.append("hold paths")

    timing = run_time(logs)
    if timing:
        print(f"synthesis run time {timing[0] / 60:.1f} min, peak memory {timing[1] / 1e6:.1f} GB")
    print(f"clock period {float(values.get('period_ps', 'nan')) / 1000:.3f} ns")
    print(f"cells {values.get('cells', '?')}, area {values.get('area_um2', '?')} um2, "
          f"flops {values.get('flops', '?')}, latches {values.get('latches', '?')}")
    print("macros " + (", ".join(f"{name} x{count}" for name, count in macros.items()) or "none"))

    print(f"{'corner':8}{'setup WNS':>12}{'setup TNS':>14}{'hold WNS':>12}{'hold TNS':>14}  (ns)")
    for corner in CORNERS:
        row = [values.get(f"{slack} {corner}", "nan") for slack in SLACKS]
        print(f"{corner:8}" + "".join(
            f"{float(value) / 1000:{width}.3f}" for value, width in zip(row, [12, 14, 12, 14])))

    for kind, corner in [("setup", "WC"), ("hold", "BC")]:
        failing_file = reports / f"failing_{kind}_{corner}.txt"
        if not failing_file.exists():
            missing.append(failing_file.name)
            continue
        units = Counter(unit_of(line.split()[5]) for line in failing_file.read_text().splitlines()
                        if len(line.split()) == 6)
        print(f"failing {kind} endpoints at {corner}: "
              f"{values.get(f'{kind}_failing_endpoints {corner}', '?')}")
        for unit, count in units.most_common():
            print(f"  {unit:16}{count}")

    print_paths("worst setup endpoints at WC, by unit", setup_paths)
    print_paths("worst hold endpoints at BC, by unit", hold_paths)

    if missing:
        print("FAIL synth: no figure for " + ", ".join(missing))
        return 1
    print("PASS synth: every report section present")
    return 0


if __name__ == "__main__":
    sys.exit(main())
