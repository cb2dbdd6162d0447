#!/usr/bin/env python3
"""Assemble the netlist of tnd_top from its top level and its units.

The top level is synthesized with every unit a black box, and each unit alone.
Their netlists and coarse netlists are joined in the work folder given first,
in the layout of a flow run, so that make sta and synth_report.py read them
as one design. A unit's folder may end in @COMMIT to name the commit of its
RTL, otherwise the folder's rtl_commit.txt gives it. The commits are written
to units.txt beside the joined netlist. A missing run, unit or commit, or a
module defined twice ends the script with an error.
"""

import json
import os
import re
import sys

TOP = "tnd_top"


def results(work, design):
    return os.path.join(work, "results", "asap7", design, "base")


def read(path):
    if not os.path.isfile(path):
        sys.exit(f"synth_assemble: missing file {path}")
    with open(path) as handle:
        return handle.read()


def commit_of(work, commit):
    if commit:
        return commit
    path = os.path.join(work, "rtl_commit.txt")
    if not os.path.isfile(path):
        sys.exit(f"synth_assemble: no commit given for {work} and no {path}")
    with open(path) as handle:
        text = handle.read().strip()
    if not text:
        sys.exit(f"synth_assemble: {path} is empty")
    return text


def unit_design(work):
    found = os.listdir(os.path.join(work, "results", "asap7"))
    if len(found) != 1:
        sys.exit(f"synth_assemble: expected one design in {work}, found {found}")
    return found[0]


def main():
    if len(sys.argv) < 4:
        print("usage: synth_assemble.py OUT_WORK GLUE_WORK UNIT_WORK...")
        return 1
    out_work, glue_work, unit_works = sys.argv[1], sys.argv[2], sys.argv[3:]
    out = results(out_work, TOP)
    os.makedirs(out, exist_ok=True)
    os.makedirs(os.path.join(out_work, "reports", "asap7", TOP, "base"), exist_ok=True)

    glue = read(os.path.join(results(glue_work, TOP), "1_2_yosys.v"))
    commits = [("top", glue_work, commit_of(glue_work, None))]
    with open(os.path.join(results(glue_work, TOP), "mem.json")) as handle:
        design = json.load(handle)
    modules = design["modules"]
    instances = {cell["type"]: cell for cell in modules[TOP]["cells"].values()
                 if cell["type"].startswith("tnd_")}
    needed = set(instances)

    # The black boxes are written with every parameter of the unit, which the
    # timer cannot read. Units are synthesized alone with their defaults, so
    # the lists are dropped and the port widths are compared below instead.
    glue = re.sub(r"^(  tnd_\w+) #\(\n(?:    .*\n)*?  \) (u_\w+ \()", r"\1 \2", glue, flags=re.M)

    # units are named after their own module, so their modules never collide
    texts = [glue]
    defined = set(re.findall(r"^module\s+\\?(\S+)", glue, re.M))
    for spec in unit_works:
        work, _, commit = spec.partition("@")
        unit = unit_design(work)
        text = read(os.path.join(results(work, unit), "1_2_yosys.v"))
        names = set(re.findall(r"^module\s+\\?(\S+)", text, re.M))
        if names & defined:
            sys.exit(f"synth_assemble: {unit} defines {sorted(names & defined)[:3]} again")
        defined |= names
        texts.append(text)
        with open(os.path.join(results(work, unit), "mem.json")) as handle:
            unit_modules = json.load(handle)["modules"]
        ports = unit_modules[unit]["ports"]
        wired = instances[unit]["connections"]
        for port in sorted(set(ports) | set(wired)):
            width = len(ports[port]["bits"]) if port in ports else None
            if port not in wired or width != len(wired[port]):
                sys.exit(f"synth_assemble: port {port} of {unit} does not match the top level")
        for name, module in unit_modules.items():
            module.get("attributes", {}).pop("top", None)
            # the glue run holds each unit as an empty black box
            if name not in modules or "blackbox" in modules[name].get("attributes", {}):
                modules[name] = module
        needed.discard(unit)
        commits.append((unit[len("tnd_"):], work, commit_of(work, commit)))
        print(f"synth_assemble: {unit} from {work}, RTL of {commits[-1][2]}")

    if needed:
        sys.exit(f"synth_assemble: no netlist for {sorted(needed)}")

    with open(os.path.join(out, "1_2_yosys.v"), "w") as handle:
        handle.write("\n".join(texts))
    with open(os.path.join(out, "mem.json"), "w") as handle:
        json.dump(design, handle)
    with open(os.path.join(out, "units.txt"), "w") as handle:
        for unit, work, commit in commits:
            handle.write(f"{unit} {commit} {work}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
