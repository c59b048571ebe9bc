#!/usr/bin/env python3
"""Writes formal/write.sby and formal/step_<step>.sby from the order unit's RTL files.

With --check it writes nothing and fails if a committed file differs, which happens when a step
file is added or removed.
"""

import glob
import os
import re
import sys

STEPS = ["fill", "front", "select", "sort", "filter"]

# helpers of a step that its proof keeps, because they steer the control the proof needs
KEEP = ["ilm_order_filter_phi", "ilm_order_filter_eta", "ilm_order_filter_out"]

# step signals that steer only the step's own token fields or its finish, cut in its proof
CUTS = {
    "front": ["w:u_order.u_front.done"],
    "sort": ["w:u_order.u_sort.last_row_done"],
}

# steps whose RAM addresses come from the datapath their proof cuts
NO_SLOTS = ["front", "sort"]

DEPTH = {"write": 2, "filter": 6}

# the shared multiplier is datapath, cut in every proof
COMMON_BLACKBOXES = ["ilm_ram_1r1w", "ilm_rsqrt_table", "ilm_order_mult"]
BENCH = ["ilm_formal_pkg.sv", "ilm_formal_step.sv", "ilm_formal_slot.sv", "ilm_formal_write.sv"]

# included by the bench, so listed among the files but not read on their own
INCLUDES = ["ilm_typedef.svh"]


def order_files(root):
    names = {os.path.basename(path) for path in glob.glob(os.path.join(root, "rtl/ilm_order_*.sv"))}
    names |= {"ilm_order_%s.sv" % step for step in STEPS}

    # each step after its helpers, in pipeline order
    def key(name):
        base = name[:-3]
        for index, step in enumerate(STEPS):
            if base == "ilm_order_" + step:
                return (index, 1, name)
            if base.startswith("ilm_order_%s_" % step):
                return (index, 0, name)
        return (len(STEPS), 0, name)

    return sorted(names, key=key)


def has_type_parameter(root, name):
    with open(os.path.join(root, "rtl", name)) as handle:
        return re.search(r"\bparameter\s+type\b", handle.read()) is not None


def output_ports(root, step):
    with open(os.path.join(root, "rtl", "ilm_order_%s.sv" % step)) as handle:
        text = handle.read()
    header = text[:text.index(");")]
    return re.findall(r"^\s*output\s+[^;,]*?(\w+)\s*,?\s*$", header, re.M)


# Yosys-slang cannot blackbox a module with a type parameter, which every step has. A step that
# a proof leaves out is therefore read and its outputs cut instead, and opt_clean then drops its
# logic.
def step_cuts(root, step):
    return ["w:u_order.u_%s.%s" % (step, port) for port in output_ports(root, step)]


def path_of(name):
    if name.startswith("fakeregfile"):
        return "../syn/models/" + name
    if name.startswith("ilm_formal"):
        return name
    return "../rtl/" + name


def sby_text(rtl, defines, blackboxes, comments, depth, cuts):
    files = rtl + BENCH
    lines = [
        "[options]",
        "mode prove",
        "# k-induction, so a pass holds at every depth",
        "depth %d" % depth,
        "timeout 300",
        "",
        "[engines]",
        "smtbmc yices",
        "",
        "[script]",
        " ".join(["read_slang"] + ["-D" + define for define in defines]
                 + ["--top ilm_formal_write"]
                 + ["--blackboxed-module " + module for module in blackboxes] + files),
    ]
    lines += comments
    lines.append("cutpoint -blackbox")
    lines += ["cutpoint " + cut for cut in cuts]
    lines += ["opt_clean", "hierarchy -top ilm_formal_write", "", "[files]"]
    lines += [path_of(name) for name in files + INCLUDES]
    return "\n".join(lines) + "\n"


def proofs(root):
    order = order_files(root)
    rtl = (["ilm_pkg.sv", "ilm_fifo.sv", "ilm_ram_1r1w.sv", "fakeregfile_128x64.sv"]
           + order + ["ilm_rsqrt_table.sv", "ilm_rsqrt.sv", "ilm_order.sv"])
    header = "# written by formal/order_sby.py"
    texts = {}
    helpers = [name[:-3] for name in order
               if re.match(r"ilm_order_(%s)_" % "|".join(STEPS), name)
               and not name.endswith("_pkg.sv") and not has_type_parameter(root, name)]
    texts["write"] = sby_text(
        rtl, ["FORMAL"], helpers + COMMON_BLACKBOXES,
        [header, "# the steps become free outputs under their contracts",
         "# assumptions are proved by step_<step>.sby"],
        DEPTH["write"], [cut for step in STEPS for cut in step_cuts(root, step)])
    for index, step in enumerate(STEPS):
        # a step's package is read, never cut
        helpers = [name[:-3] for name in order
                   if re.match(r"ilm_order_(%s)_" % "|".join(STEPS), name)
                   and not (name.startswith("ilm_order_%s_" % step) and name[:-3] in KEEP)
                   and not name.endswith("_pkg.sv") and not has_type_parameter(root, name)]
        defines = ["FORMAL", "ILM_FORMAL_STEPS", "ILM_FORMAL_STEP_" + step.upper()]
        if step in NO_SLOTS:
            defines.append("ILM_FORMAL_NO_SLOTS")
        comments = [header, "# the other steps, the RAMs and the %s datapath become free outputs" % step]
        if index > 0:
            comments.append("# assumptions are proved by step_%s.sby" % STEPS[index - 1])
        texts["step_" + step] = sby_text(
            rtl, defines,
            helpers + COMMON_BLACKBOXES, comments, DEPTH.get(step, 4),
            [cut for other in STEPS if other != step for cut in step_cuts(root, other)]
            + CUTS.get(step, []))
    return texts


def main():
    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    check = "--check" in sys.argv[1:]
    stale = []
    for name, text in proofs(root).items():
        path = os.path.join(root, "formal", name + ".sby")
        old = open(path).read() if os.path.exists(path) else None
        if old == text:
            continue
        if check:
            stale.append(name + ".sby")
        else:
            with open(path, "w") as handle:
                handle.write(text)
    if stale:
        print("formal/order_sby.py: stale %s, run formal/order_sby.py" % ", ".join(stale))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
