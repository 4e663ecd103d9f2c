import re
import sys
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
]
ENDPOINT_FILES = {"setup": "endpoints_setup_WC.txt", "hold": "endpoints_hold_BC.txt"}
STEP_LOGS = ["1_1_yosys_canonicalize.log", "1_2_yosys.log", "1_synth.log"]
WORST_COUNT = 10

# OpenSTA gives 1e30 when nothing is constrained, which counts as no figure.
NO_FIGURE = 1e20


def unit_of(pin):
    match = re.match(r"\\?(u_[A-Za-z0-9_]+)[./\\]", pin)
    return match.group(1) if match else "top"


def read_summary(path):
    values = {}
    macros = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 3 and words[0] == "macro":
            macros[words[1]] = words[2]
        elif len(words) == 3:
            values[f"{words[0]} {words[1]}"] = words[2]
        elif len(words) == 2:
            values[words[0]] = words[1]
    return values, macros


def read_endpoints(path):
    rows = []
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 3:
            rows.append((float(words[0]), words[1], words[2]))
    return rows


def seconds(text):
    total = 0.0
    for part in text.split(":"):
        total = total * 60 + float(part)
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


def ns(value_ps):
    return f"{float(value_ps) / 1000:.3f}"


def print_worst(title, rows):
    print(title)
    for unit in UNITS + ["top"]:
        unit_rows = [row for row in rows[:WORST_COUNT] if unit_of(row[2]) == unit]
        if not unit_rows:
            continue
        print(f"  {unit}")
        for slack, start, end in unit_rows:
            print(f"    {ns(slack):>8} ns  {start}  ->  {end}")


def main():
    reports = Path(sys.argv[1])
    logs = Path(sys.argv[2])
    summary = reports / "synth_summary.txt"
    if not summary.exists():
        print(f"FAIL synth: {summary} is missing")
        return 1

    values, macros = read_summary(summary)
    missing = []
    for key in REQUIRED:
        try:
            if abs(float(values[key])) >= NO_FIGURE:
                missing.append(key)
        except (KeyError, ValueError):
            missing.append(key)

    endpoints = {}
    for kind, name in ENDPOINT_FILES.items():
        path = reports / name
        endpoints[kind] = read_endpoints(path) if path.exists() else []
        if not endpoints[kind]:
            missing.append(name)

    # DESIGN
    timing = run_time(logs)
    if timing:
        print(f"synthesis run time {timing[0] / 60:.1f} min, peak memory {timing[1] / 1e6:.1f} GB")
    print(f"clock period {ns(values.get('period_ps', 'nan'))} ns")
    print(f"cells {values.get('cells', '?')}, area {values.get('area_um2', '?')} um2, "
          f"flops {values.get('flops', '?')}, latches {values.get('latches', '?')}")
    print("macros " + (", ".join(f"{name} x{count}" for name, count in macros.items()) or "none"))

    # CORNERS
    print(f"{'corner':8}{'setup WNS':>12}{'setup TNS':>14}{'hold WNS':>12}{'hold TNS':>14}  (ns)")
    for corner in CORNERS:
        row = [ns(values.get(f"{slack} {corner}", "nan")) for slack in SLACKS]
        print(f"{corner:8}{row[0]:>12}{row[1]:>14}{row[2]:>12}{row[3]:>14}")

    # UNITS
    print(f"{'unit':16}{'setup WNS WC':>14}{'failing setup':>15}{'failing hold BC':>17}")
    unit_worst = []
    for unit in UNITS + ["top"]:
        setup = [row for row in endpoints["setup"] if unit_of(row[2]) == unit]
        hold = [row for row in endpoints["hold"] if unit_of(row[2]) == unit]
        if not setup and not hold:
            print(f"{unit:16}{'no endpoints':>14}")
            continue
        worst = ns(setup[0][0]) if setup else "-"
        if setup:
            unit_worst.append((unit, setup[0]))
        failing_setup = sum(1 for row in setup if row[0] < 0)
        failing_hold = sum(1 for row in hold if row[0] < 0)
        print(f"{unit:16}{worst:>14}{failing_setup:>15}{failing_hold:>17}")

    print("worst setup path into each unit at WC")
    for unit, (slack, start, end) in unit_worst:
        print(f"  {unit:16}{ns(slack):>8} ns  {start}  ->  {end}")

    print_worst(f"worst {WORST_COUNT} setup endpoints at WC, by unit", endpoints["setup"])
    print_worst(f"worst {WORST_COUNT} hold endpoints at BC, by unit", endpoints["hold"])

    if missing:
        print("FAIL synth: no figure for " + ", ".join(missing))
        return 1
    print("PASS synth: every report section present")
    return 0


if __name__ == "__main__":
    sys.exit(main())
