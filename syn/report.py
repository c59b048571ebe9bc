#!/usr/bin/env python3
import re
import sys
from pathlib import Path


def value(path, pattern):
    if not path.exists():
        return None
    match = re.search(pattern, path.read_text(), re.M)
    return match.group(1) if match else None


def main():
    work = Path(sys.argv[1])
    failures = 0
    print(f"{'unit':<12} {'cells':>9} {'area um2':>12} {'wc setup slack ps':>18}")
    for unit in sys.argv[2:]:
        reports = work / "reports" / "asap7" / unit / "base"
        stat = reports / "synth_stat.txt"
        cells = value(stat, r"^\s*(\d+)\s+[\d.eE+-]+\s+cells\s*$") or value(stat, r"Number of cells:\s*(\d+)")
        area = value(stat, r"Chip area for (?:top )?module.*?:\s*([\d.]+)")
        slack = value(reports / "1_Post_synthesis.rpt", r"^worst slack max\s+(-?[\d.]+)")
        if cells is None or slack is None:
            failures += 1
        print(f"{unit:<12} {cells or 'missing':>9} {area or 'missing':>12} {slack or 'missing':>18}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
