#!/usr/bin/env python3
import json
import os
import re
import sys
from pathlib import Path

UNIT_CELL = re.compile(r"^\s*(\d+)\s+\S+\s+(ilm_\w+)\s*$", re.M)
LATE_OUTPUT = re.compile(r"^late output (\S+) (\d+) ps ([\d.]+) of the period$", re.M)
SECTION = re.compile(r"^section (\S+) cells (\d+) area ([\d.]+) slack (\S+)$", re.M)
SECTION_PATH = re.compile(r"^path (\S+) from (\S+) to (\S+) slack (\S+)$", re.M)
OUTPUT_SUMMARY = re.compile(r"^outputs timed (\d+), late (\d+), share (\d+) ps$", re.M)


def value(path, pattern):
    if not path.exists():
        return None
    match = re.search(pattern, path.read_text(), re.M)
    return match.group(1) if match else None


def synthesis(work, unit, timing="1_Post_synthesis.rpt"):
    reports = work / "reports" / "asap7" / unit / "base"
    stat = reports / "synth_stat.txt"
    text = stat.read_text() if stat.exists() else ""

    # A netlist that keeps its hierarchy has the totals over all leaf cells in the last block of
    # the design hierarchy. Its list of modules above that block would count as unit boxes.
    hierarchy = text.rfind("=== design hierarchy ===")
    if hierarchy >= 0:
        text = text[hierarchy:]
        text = text[text.rfind("Count including submodules") :]
    cells = re.search(r"^\s*(\d+)\s+(?:[\d.eE+-]+\s+)?cells\s*$", text, re.M) or re.search(
        r"Number of cells:\s*(\d+)", text
    )
    area = re.search(r"Chip area for (?:top )?module.*?:\s*([\d.]+)", text)
    slack = value(reports / timing, r"^worst slack max\s+(-?[\d.]+)")
    boxes = sum(int(count) for count, _ in UNIT_CELL.findall(text))
    return (
        int(cells.group(1)) - boxes if cells else None,
        area.group(1) if area else None,
        slack,
    )


def products(modules, name, memo):
    if name not in memo:
        total = constant = 0
        for cell in modules[name].get("cells", {}).values():
            if cell["type"] in modules:
                below = products(modules, cell["type"], memo)
                total += below[0]
                constant += below[1]
                continue
            if cell["type"] == "$mul":
                count = 1
            elif cell["type"].startswith("$macc"):
                count = int(cell["parameters"].get("NPRODUCTS", "0"), 2)
            else:
                continue
            total += count
            operands = [cell["connections"].get(port, ["x"]) for port in ("A", "B")]
            if any(all(bit in ("0", "1") for bit in operand) for operand in operands):
                constant += count
        memo[name] = (total, constant)
    return memo[name]


def netlist_modules(work, unit):
    netlist = work / "results" / "asap7" / unit / "base" / "mem.json"
    if not netlist.exists():
        return None, None
    modules = json.loads(netlist.read_text())["modules"]
    top = next((name for name, module in modules.items() if module.get("attributes", {}).get("top")), unit)
    return modules, top


def multipliers(work, unit):
    modules, top = netlist_modules(work, unit)
    if modules is None:
        return None
    total, constant = products(modules, top, {})
    return f"{total} ({constant} const)"


def sections(work, unit):
    report = work / "reports" / "asap7" / unit / "base" / "sections.rpt"
    modules, top = netlist_modules(work, unit)
    if modules is None or not report.exists():
        print(f"{unit}: no sections report or no mem.json")
        return False
    memo = {}
    found = {}
    for instance, cell in modules[top].get("cells", {}).items():
        if cell["type"] in modules:
            found[instance] = products(modules, cell["type"], memo)
    top_total = products(modules, top, memo)
    loose = (top_total[0] - sum(p[0] for p in found.values()), top_total[1] - sum(p[1] for p in found.values()))
    found["(top)"] = loose

    text = report.read_text()
    lines = SECTION.findall(text)
    if not lines:
        print(f"{unit}: no section lines in {report}")
        return False
    print(f"{'section':<24} {'cells':>9} {'area um2':>12} {'wc setup slack ps':>18} {'multipliers':>16}")
    matched = True
    for name, cells, area, slack in lines:
        if name in found:
            total, constant = found[name]
            print(f"{name:<24} {cells:>9} {area:>12} {slack:>18} {f'{total} ({constant} const)':>16}")
        else:
            print(f"{name:<24} {cells:>9} {area:>12} {slack:>18} {'missing':>16}")
            matched = False

    print()
    for name, start, end, slack in SECTION_PATH.findall(text):
        print(f"{name}: {start} to {end}, {slack} ps")
    return matched


def late_outputs(work, unit):
    log = work / "models" / f"{unit}.log"
    if not log.exists():
        print(f"{unit}: no timing model log")
        return False
    text = log.read_text()
    summary = OUTPUT_SUMMARY.search(text)
    if not summary:
        print(f"{unit}: no output summary in {log}")
        return False
    late = LATE_OUTPUT.findall(text)
    if len(late) != int(summary.group(2)):
        print(f"{unit}: {summary.group(2)} late outputs counted but {len(late)} listed")
        return False
    print(f"{unit}: {summary.group(1)} outputs, {summary.group(2)} past {summary.group(3)} ps")
    for port, arrival, fraction in late:
        print(f"  {port} {arrival} ps ({fraction} of the period)")
    return True


def row(name, cells, area, slack, products=None):
    print(
        f"{name:<12} {cells if cells is not None else 'missing':>9} {area or 'missing':>12} "
        f"{slack or 'missing':>18} {products if products is not None else 'missing':>16}"
    )


def main():
    if sys.argv[1] == "--sections":
        sys.exit(0 if sections(Path(sys.argv[2]), sys.argv[3]) else 1)
    top = sys.argv[1] == "--top"
    arguments = sys.argv[2:] if top else sys.argv[1:]
    work = Path(arguments[0])
    units = arguments[1:]
    untimed = set(os.environ.get("TOP_UNTIMED", "").split())
    modelled = [unit for unit in units if unit not in untimed]
    failures = 0
    total_cells = 0
    total_area = 0.0
    slacks = []

    # the total counts a unit once per instance in the glue netlist, such as each QR lane
    instances = {}
    if top:
        stat = work / "reports" / "asap7" / "ilm_top_glue" / "base" / "synth_stat.txt"
        if stat.exists():
            for count, unit in UNIT_CELL.findall(stat.read_text()):
                instances[unit] = int(count)

    print(f"{'unit':<12} {'cells':>9} {'area um2':>12} {'wc setup slack ps':>18} {'multipliers':>16}")
    for unit in units:
        cells, area, slack = synthesis(work, unit)
        if cells is None or area is None or slack is None:
            failures += 1
        else:
            total_cells += cells * instances.get(unit, 1)
            total_area += float(area) * instances.get(unit, 1)
            slacks.append(float(slack))
        row(unit, cells, area, slack, multipliers(work, unit))

    # glue cells exclude the unit instances, and its slack covers the paths through the unit models
    if top:
        cells, area, slack = synthesis(work, "ilm_top_glue", "timing.rpt")
        if cells is None or area is None or slack is None:
            failures += 1
        else:
            total_cells += cells
            total_area += float(area)
            slacks.append(float(slack))
        row("glue", cells, area, slack, multipliers(work, "ilm_top_glue"))
        row("total", total_cells, f"{total_area:.0f}", f"{min(slacks):.2f}" if slacks else None, "")

        # the reset net is unbuffered in the glue netlist, so its slack is printed apart
        reset = value(work / "reports" / "asap7" / "ilm_top_glue" / "base" / "timing.rpt",
                      r"^reset slack max\s+(-?[\d.]+)")
        if reset is None:
            failures += 1
        print(f"reset paths from the synchronizer, net unbuffered: {reset or 'missing'} ps")

        # unit outputs against the sender's 30 % share, for the units that have a model
        print()
        for unit in modelled:
            if not late_outputs(work, unit):
                failures += 1
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
