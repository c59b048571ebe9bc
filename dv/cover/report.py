#!/usr/bin/env python3
import argparse
import collections
import glob
import os
import re
import sys

LINE_LIMIT = 90.0

# shared cells, and the glue that ilm_top instantiates beside its units
COMMON = {"ilm_pkg", "ilm_skid", "ilm_fifo", "ilm_ram_sp", "ilm_ram_1r1w", "ilm_coef_entries",
          "ilm_coef_cache", "ilm_refill_observer"}
TOP_GLUE = {"ilm_top", "ilm_rst_sync", "ilm_rsqrt", "ilm_rsqrt_table", "ilm_qr_route", "ilm_ws_merge"}
UNITS = ["ilm_regs", "ilm_sched", "ilm_io", "ilm_qr", "ilm_order", "ilm_prec", "ilm_wstore", "ilm_sfa",
         "ilm_chase", "ilm_llr"]


def unit_of(path):
    stem = os.path.splitext(os.path.basename(path))[0]
    if stem in COMMON:
        return "common"
    if stem in TOP_GLUE:
        return "ilm_top"
    for unit in UNITS:
        if stem == unit or stem.startswith(unit + "_"):
            return unit
    return "common"


def read_points(path):
    # one line per point: C '<key 0x02 value, separated by 0x01>' count
    points = collections.Counter()
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                sys.exit(f"coverage: cannot parse {path}:{number}")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            key = (fields.get("f", ""), int(fields.get("l", "0")), fields.get("n", ""),
                   fields.get("t", ""), fields.get("o", ""))
            # instances of one source point count once, hit if any instance was
            points[key] = max(points[key], int(match.group(2)))
    return points


def read_list(path, fields):
    entries = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, fields - 1)
            if len(parts) < fields:
                sys.exit(f"coverage: {path}:{number} needs {fields} fields: {text}")
            entries.append(parts)
    return entries


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--merged", required=True)
    parser.add_argument("--points", required=True, help="folder of cover_hit count files")
    parser.add_argument("--cover-list", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    failures = []

    points = read_points(args.merged)
    rtl = {key: count for key, count in points.items() if key[0].startswith("rtl/")}
    if not rtl:
        sys.exit(f"coverage: no RTL points in {args.merged}")

    known = {}
    for target, name, reason in read_list(args.known, 3):
        if target == "coverage":
            known[name] = reason

    # exclusions: file:line and the reason
    excluded = {}
    for place, reason in read_list(args.exclusions, 2):
        match = re.match(r"^(rtl/\S+):(\d+)$", place)
        if not match:
            sys.exit(f"coverage: exclusion '{place}' is not file:line")
        excluded[(match.group(1), int(match.group(2)))] = reason
    used = set()

    # line and branch points by unit
    totals = collections.defaultdict(lambda: [0, 0, 0, 0, 0])
    holes = collections.defaultdict(list)
    for (path, line, column, kind, comment), count in sorted(rtl.items()):
        unit = unit_of(path)
        if kind in ("line", "branch"):
            if (path, line) in excluded:
                used.add((path, line))
                totals[unit][2] += 1
                continue
            totals[unit][0] += 1
            if count:
                totals[unit][1] += 1
            else:
                holes[unit].append(f"{path}:{line}:{column} {kind} {comment}")
        elif kind == "toggle":
            totals[unit][3] += 1
            if count:
                totals[unit][4] += 1

    for place in sorted(set(excluded) - used):
        failures.append(f"exclusion {place[0]}:{place[1]} matches no line or branch point")

    os.makedirs(args.out, exist_ok=True)
    report = ["| Unit | Line and branch points | Hit | Lines (%) | Excluded | Toggle bits hit (%) | Result |",
              "|---|---|---|---|---|---|---|"]
    for unit in sorted(totals):
        total, hit, skipped, toggles, toggled = totals[unit]
        percent = 100.0 * hit / total if total else 100.0
        toggle = f"{100.0 * toggled / toggles:.1f}" if toggles else "not measured"
        if percent >= LINE_LIMIT:
            result = "pass"
        elif unit in known:
            result = "known issue"
        else:
            result = "FAIL"
            failures.append(f"{unit}: {percent:.1f} % of lines and branches, below {LINE_LIMIT:.0f} %")
        report.append(f"| {unit} | {total} | {hit} | {percent:.1f} | {skipped} | {toggle} | {result} |")
        with open(os.path.join(args.out, f"{unit}.txt"), "w") as handle:
            handle.write(f"{unit}: {hit} of {total} line and branch points hit ({percent:.1f} %)\n")
            handle.writelines(f"not hit {hole}\n" for hole in holes[unit])

    # cover points from the harness count files, and from SV cover properties of the same name
    listed = []
    if os.path.exists(args.cover_list):
        listed = [name for name, _ in read_list(args.cover_list, 2)]
    else:
        failures.append(f"cover point list {args.cover_list} is missing")
    hits = collections.Counter()
    files = sorted(glob.glob(os.path.join(args.points, "**", "*.txt"), recursive=True))
    for path in files:
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                match = re.match(r"^(\S+) (\d+)$", line.strip())
                if not match:
                    sys.exit(f"coverage: cannot parse {path}:{number}")
                hits[match.group(1)] += int(match.group(2))
    for (path, line, column, kind, comment), count in rtl.items():
        if kind == "user":
            for name in listed:
                if comment in (name, name.replace(".", "_")):
                    hits[name] += count

    report += ["", "| Cover point | Hits | Result |", "|---|---|---|"]
    for name in listed:
        if hits[name]:
            result = "pass"
        elif name in known:
            result = "known issue"
        else:
            result = "FAIL"
            failures.append(f"cover point {name} has no hit")
        report.append(f"| {name} | {hits[name]} | {result} |")
    for name in sorted(set(hits) - set(listed)):
        report.append(f"| {name} (not listed) | {hits[name]} | |")

    for name in sorted(known):
        if name not in totals and name not in listed:
            failures.append(f"known issue '{name}' names no unit or cover point")

    text = "\n".join(report) + "\n"
    with open(os.path.join(args.out, "report.md"), "w") as handle:
        handle.write(text)
    print(text, end="")
    print(f"{len(files)} cover point files, {len(listed)} cover points listed, {len(used)} lines excluded")
    for line in failures:
        print(f"FAIL {line}")
    print(f"coverage: {len(failures)} failures")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
