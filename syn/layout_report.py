#!/usr/bin/env python3
import json
import math
import re
import subprocess
import sys
from pathlib import Path

PEAK = re.compile(r"Peak memory: (\d+)KB")
CORNER = re.compile(r"^(\w+) (setup|hold|recovery|removal) (-?[\d.]+|none|untimed)$")
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
NETS = re.compile(r"^signal nets (\d+) unrouted (\d+)$", re.M)
ROUTED_NETS = Path(__file__).with_name("routed_nets.py")


class Missing(Exception):
    pass


def metrics(path):
    if not path.exists():
        raise Missing(f"no {path}")
    pairs = json.loads(path.read_text(), object_pairs_hook=list)
    return {key: value for key, value in pairs}


def metric(table, key, path):
    if key not in table:
        raise Missing(f"no {key} in {path}")
    return table[key]


def corner_slack(path):
    if not path.exists():
        raise Missing(f"no {path}")
    slack = {}
    for line in path.read_text().splitlines():
        match = CORNER.match(line.strip())
        if not match:
            raise Missing(f"unparsed line '{line}' in {path}")
        corner, check, value = match.groups()
        if value == "untimed":
            raise Missing(f"{corner} {check} untimed in {path}")
        # recovery and removal are none only in a block without reset pins
        if value == "none" and check in ("setup", "hold"):
            raise Missing(f"no {corner} {check} paths in {path}")
        if (corner, check) in slack:
            raise Missing(f"two {corner} {check} lines in {path}")
        slack[corner, check] = None if value == "none" else float(value)
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise Missing(f"no {corner} {check} slack in {path}")
    return slack


def peak_memory(logs):
    peaks = []
    for stage in ("5_2_route", "6_report"):
        log = logs / f"{stage}.log"
        if not log.exists():
            raise Missing(f"no {log}")
        if not PEAK.search(log.read_text()):
            raise Missing(f"no peak memory in {log}")
    for log in logs.glob("*.log"):
        peaks += [int(kb) for kb in PEAK.findall(log.read_text())]
    return max(peaks) / 1024 / 1024


def unrouted_nets(odb):
    # a signal net with two or more pins and no wire in the final database is left open
    if not odb.exists():
        raise Missing(f"no {odb}")
    run = subprocess.run(["openroad", "-python", "-exit", str(ROUTED_NETS), str(odb)],
                         capture_output=True, text=True, timeout=1800)
    match = NETS.search(run.stdout)
    if run.returncode != 0 or not match:
        raise Missing(f"no net count from {odb}: {run.stderr.strip()[-200:]}")
    return int(match.group(1)), int(match.group(2))


def unit_row(work, variant, unit):
    reports = work / "reports" / "asap7" / unit / variant
    logs = work / "logs" / "asap7" / unit / variant

    route_path = logs / "5_2_route.json"
    drc = metric(metrics(route_path), "detailedroute__route__drc_errors", route_path)

    final_path = logs / "6_report.json"
    final = metrics(final_path)
    # the flow's standard-cell totals leave out the fill cells
    cells = metric(final, "finish__design__instance__count__stdcell", final_path)
    area = metric(final, "finish__design__instance__area__stdcell", final_path)
    macros = metric(final, "finish__design__instance__count__macros", final_path)

    nets, unrouted = unrouted_nets(work / "results" / "asap7" / unit / variant / "6_final.odb")
    slack = corner_slack(reports / "6_corner_slack.rpt")
    memory = peak_memory(logs)

    figures = [f"{cells:,}", f"{macros}", f"{area:,.0f}"]
    figures += [
        "none" if slack[corner, check] is None else f"{slack[corner, check]:+.1f}"
        for corner in CORNERS
        for check in CHECKS
    ]
    figures += [f"{unrouted} of {nets:,}", f"{drc}", f"{memory:.1f}"]
    # a slack printed as -0.00 is negative too
    failed = drc != 0 or unrouted != 0 or any(
        value is not None and math.copysign(1, value) < 0 for value in slack.values())
    return figures, failed


def main():
    if len(sys.argv) < 4:
        sys.exit("usage: layout_report.py WORK_HOME VARIANT UNIT...")
    work = Path(sys.argv[1])
    variant = sys.argv[2]
    units = sys.argv[3:]

    slack_columns = [f"{corner} {check} slack (ps)" for corner in CORNERS for check in CHECKS]
    columns = ["Unit", "Cells without fill", "Macros", "Area without fill (um^2)", *slack_columns,
               "Unrouted nets", "Routing DRC", "Peak memory (GB)"]
    print("| " + " | ".join(columns) + " |")
    print("|" + "---|" * len(columns))
    errors = []
    for unit in units:
        try:
            figures, failed = unit_row(work, variant, unit)
            if failed:
                errors.append(f"{unit}: negative slack, unrouted nets or routing DRC")
        except Missing as error:
            errors.append(f"{unit}: {error}")
            figures = ["missing"] * (len(columns) - 1)
        print(f"| `{unit}` | " + " | ".join(figures) + " |")

    for error in errors:
        print(error, file=sys.stderr)
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
