import re
import sys
from pathlib import Path

CORNERS = ["WC", "BC"]
FIGURES = ["cells", "area_um2", "utilization_pct"]
FIGURES += [f"{kind}_wns {corner}" for corner in CORNERS for kind in ("setup", "hold")]
FIGURES += ["drc_violations", "unrouted_nets"]
SLACKS = [figure for figure in FIGURES if "_wns" in figure]
COUNTS = ["drc_violations", "unrouted_nets"]

# OpenSTA gives 1e30 when nothing is constrained, which counts as no figure.
NO_FIGURE = 1e20


def read_summary(path):
    values = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 3:
            values[f"{words[0]} {words[1]}"] = words[2]
        elif len(words) == 2:
            values[words[0]] = words[1]
    return values


def drc_count(log):
    counts = re.findall(r"Number of violations = (\d+)", log.read_text(errors="replace"))
    return counts[-1] if counts else None


def check_run(root, cut):
    reports = root / cut / "reports" / "asap7" / "mkc_iocu" / cut
    logs = root / cut / "logs" / "asap7" / "mkc_iocu" / cut
    summary = reports / "layout_summary.txt"
    route_log = logs / "5_2_route.log"
    values = read_summary(summary) if summary.exists() else {}
    if route_log.exists():
        values["drc_violations"] = drc_count(route_log)

    figures = {}
    missing = []
    for name in FIGURES:
        try:
            figures[name] = float(values[name])
        except (KeyError, TypeError, ValueError):
            missing.append(name)
            continue
        if abs(figures[name]) >= NO_FIGURE:
            missing.append(name)
            del figures[name]

    for name in FIGURES:
        shown = f"{figures[name]:g}" if name in figures else "missing"
        if name in SLACKS and name in figures:
            shown = f"{figures[name] / 1000:.3f} ns"
        print(f"{cut:16} {name.replace(' ', '_'):22} {shown}")

    misses = [name for name in SLACKS if name in figures and figures[name] < 0]
    misses += [name for name in COUNTS if name in figures and figures[name] != 0]
    if missing:
        print(f"FAIL layout_{cut}: no figure for {', '.join(missing)}")
        return False
    if misses:
        print(f"FAIL layout_{cut}: {', '.join(misses)}")
        return False
    print(f"PASS layout_{cut}")
    return True


def main():
    if len(sys.argv) < 3:
        print("usage: layout_report.py <layout build folder> <cut>...")
        return 1
    root = Path(sys.argv[1])
    results = [check_run(root, cut) for cut in sys.argv[2:]]
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
