#!/usr/bin/env python3
import json
import re
import sys


def count(path, pattern):
    text = open(path).read()
    match = re.search(pattern, text)
    if not match:
        sys.exit(f"elab: no result found in {path}")
    return int(match.group(1)), text


def main():
    yosys_log, check_log, latch_log, netlist = sys.argv[1:5]
    failures = []

    warnings, text = count(yosys_log, r"Build succeeded: 0 errors, (\d+) warnings?")
    if warnings:
        failures += re.findall(r"^\S+:\d+:\d+: warning: .*", text, re.M)

    problems, text = count(check_log, r"Found and reported (\d+) problems\.")
    if problems:
        failures += re.findall(r"^Warning:.*(?:\n[ \t].*)*", text, re.M)

    latches, _ = count(latch_log, r"(\d+) objects\.")
    if latches:
        failures.append(f"{latches} latch cells")

    # read_slang ties bits of a variable that nothing assigns to x, which the check pass
    # cannot see, so look for public wires and submodule connections that resolve to x
    design = json.load(open(netlist))
    for module, body in design["modules"].items():
        for name, net in body["netnames"].items():
            if net.get("hide_name"):
                continue
            undriven = [i for i, bit in enumerate(net["bits"]) if bit == "x"]
            if undriven:
                failures.append(f"undriven bits {undriven} of {module}.{name}")
        for name, cell in body.get("cells", {}).items():
            ports = design["modules"].get(cell["type"], {}).get("ports", {})
            for port, info in ports.items():
                bits = cell["connections"].get(port, ["x"] * len(info["bits"]))
                undriven = [i for i, bit in enumerate(bits) if bit == "x"]
                if undriven and info["direction"] != "output":
                    failures.append(f"undriven bits {undriven} of {module}.{name}.{port}")

    for line in failures:
        print(line)
    print(f"elab: {warnings} frontend warnings, {problems} check problems, {latches} latches, "
          f"{len(failures)} findings")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
