import re
import sys
from pathlib import Path

# Unit instances of each block's top, in the order they are reported.
UNITS = {
    "mkc_iocu": [
        "u_frontend",
        "u_order_engine",
        "u_wr_tracker",
        "u_rd_tracker",
        "u_fabric_port",
        "u_containment",
        "u_regs",
    ],
    "mkc_home": [
        "u_ingress",
        "u_pipeline",
        "u_tracker",
        "u_snoop",
        "u_data",
        "u_memory",
        "u_egress",
        "u_regs",
    ],
}
CORNERS = ["WC", "BC"]
SLACKS = ["setup_wns", "setup_tns", "hold_wns", "hold_tns"]
REQUIRED = ["period_ps", "cells", "area_um2", "flops", "latches"] + [
    f"{slack} {corner}" for corner in CORNERS for slack in SLACKS
]
WORST_PATHS = {"setup": "WC", "hold": "BC"}
REQUIRED += [f"worst_{kind}_path {corner}" for kind, corner in WORST_PATHS.items()]
ENDPOINT_FILES = {"setup": "endpoints_setup_WC.txt", "hold": "endpoints_hold_BC.txt"}
HIERARCHY_FILE = "synth_hierarchy.txt"
REGISTER_FILE = "synth_registers.txt"
# Arrays above this size belong behind the RAM wrapper unless the design notes say otherwise.
ARRAY_LIMIT_BITS = 4096
LARGEST_REGISTERS = 12
BLOCK_MIN_CELLS = 2000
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
    paths = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 7 and words[0].startswith("worst_"):
            key = f"{words[0]} {words[1]}"
            values[key] = words[2]
            paths[key] = {"start": words[3], "end": words[4], "cells": words[5],
                          "crossed": words[6].split(",")}
        elif len(words) == 3 and words[0] == "macro":
            macros[words[1]] = words[2]
        elif len(words) == 3:
            values[f"{words[0]} {words[1]}"] = words[2]
        elif len(words) == 2:
            values[words[0]] = words[1]
    return values, macros, paths


def read_endpoints(path):
    rows = []
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 3:
            rows.append((float(words[0]), words[1], words[2]))
    return rows


def read_hierarchy(path):
    levels = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 5:
            levels[words[0]] = {"cells": int(words[1]), "flops": int(words[2]),
                                "area": float(words[3]), "macros": int(words[4])}
    return levels


def read_registers(path):
    rows = []
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 2:
            rows.append((int(words[0]), words[1]))
    return sorted(rows, reverse=True)


def print_levels(title, levels, names, total):
    print(f"{title:44}{'cells':>9}{'share':>7}{'flops':>8}{'area um2':>10}{'macros':>7}")
    for name in names:
        level = levels[name]
        share = 100.0 * level["cells"] / total if total else 0.0
        print(f"{name:44}{level['cells']:>9}{share:>6.1f}%{level['flops']:>8}"
              f"{level['area']:>10.1f}{level['macros']:>7}")


def check_hierarchy(levels, values, units):
    problems = []
    top = levels.get("top")
    if top is None or str(top["cells"]) != values.get("cells"):
        problems.append("hierarchy total differs from the cell count")
    for unit in units:
        if levels.get(unit, {}).get("cells", 0) == 0:
            problems.append(f"no cells under {unit}")
    return problems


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


def print_worst(title, rows, units):
    print(title)
    for unit in units + ["top"]:
        unit_rows = [row for row in rows[:WORST_COUNT] if unit_of(row[2]) == unit]
        if not unit_rows:
            continue
        print(f"  {unit}")
        for slack, start, end in unit_rows:
            print(f"    {ns(slack):>8} ns  {start}  ->  {end}")


def main():
    if len(sys.argv) != 4 or sys.argv[3] not in UNITS:
        print("FAIL synth: usage summary.py <reports> <logs> <top>, top one of " + ", ".join(UNITS))
        return 1
    reports = Path(sys.argv[1])
    logs = Path(sys.argv[2])
    top = sys.argv[3]
    units_of_top = UNITS[top]
    summary = reports / "synth_summary.txt"
    if not summary.exists():
        print(f"FAIL synth {top}: {summary} is missing")
        return 1

    values, macros, paths = read_summary(summary)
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

    hierarchy_path = reports / HIERARCHY_FILE
    levels = read_hierarchy(hierarchy_path) if hierarchy_path.exists() else {}
    if not levels:
        missing.append(HIERARCHY_FILE)
    register_path = reports / REGISTER_FILE
    registers = read_registers(register_path) if register_path.exists() else []
    if not registers:
        missing.append(REGISTER_FILE)
    problems = check_hierarchy(levels, values, units_of_top) if levels else []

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

    # WORST PATHS
    for key, path in paths.items():
        kind = key.split("_")[1]
        print(f"worst {kind} path at {key.split()[1]}: slack {ns(values[key])} ns, "
              f"{path['cells']} cells")
        print(f"  from {path['start']}")
        print(f"  to   {path['end']}")
        print(f"  through {' -> '.join(path['crossed'])}")

    # AREA
    total = levels.get("top", {}).get("cells", 0)
    units = [unit for unit in units_of_top if unit in levels]
    if total:
        levels["outside the units"] = {
            key: levels["top"][key] - sum(levels[unit][key] for unit in units)
            for key in ("cells", "flops", "area", "macros")}
        units.append("outside the units")
    print_levels("unit", levels, ["top"] + units, total)
    blocks = sorted(name for name in levels
                    if "/" in name and levels[name]["cells"] >= BLOCK_MIN_CELLS)
    print_levels(f"block of {BLOCK_MIN_CELLS} cells or more", levels, blocks, total)
    print(f"largest registers in flops (bits), limit {ARRAY_LIMIT_BITS} bits")
    for bits, name in registers[:LARGEST_REGISTERS]:
        flag = "  over the limit" if bits > ARRAY_LIMIT_BITS else ""
        print(f"  {bits:>7}  {name}{flag}")

    # UNITS
    print(f"{'unit':16}{'setup WNS WC':>14}{'failing setup':>15}{'failing hold BC':>17}")
    unit_worst = []
    for unit in units_of_top + ["top"]:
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

    print_worst(f"worst {WORST_COUNT} setup endpoints at WC, by unit", endpoints["setup"],
                units_of_top)
    print_worst(f"worst {WORST_COUNT} hold endpoints at BC, by unit", endpoints["hold"],
                units_of_top)

    if missing:
        print(f"FAIL synth {top}: no figure for " + ", ".join(missing))
        return 1
    if problems:
        print(f"FAIL synth {top}: " + ", ".join(problems))
        return 1
    print(f"PASS synth {top}: every report section present")
    return 0


if __name__ == "__main__":
    sys.exit(main())
