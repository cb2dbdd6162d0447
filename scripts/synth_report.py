#!/usr/bin/env python3
"""Summarize a synthesis and timing run of tnd_top.

Reads the netlist, the coarse-stage netlist of the same run (mem.json), the
liberty files and the timing reports from the flow's work folder. Any missing
file, report section or unparsed figure ends the run with an error.
"""

import glob
import gzip
import json
import os
import re
import sys
from collections import defaultdict

TOP = "tnd_top"
SRAM_LIMIT = 1_600_000
MULT_LIMIT = 64
MACRO_SHAPE = re.compile(r"^fake(?:ram7|ram|regfile)_(\d+)x(\d+)$")
COPY_MODULE = "tnd_tmr_copy"
REG_MODULE = "tnd_tmr_reg"
# copies are told apart by the index of a generate scope named like g_copy
PORT = re.compile(r"[io]_\w+(\[\d+\])?")
COPY_INDEX = re.compile(r"^(.*\bg_\w*copy)\[(\d)\](.*)$")
CLASSES = ("data pipeline", "flop memory behind SECDED", "RAM model")
# a failing path: startpoint and endpoint, each with the cell or port direction
# in parentheses when the tool prints one, then the slack
FAILING_LINE = re.compile(r"(\S+)(?:\s+\([^()\s]+\))?\s+(\S+)(?:\s+\([^()\s]+\))?\s+(-?[0-9]+(?:\.[0-9]+)?)")


class ReportError(Exception):
    pass


def need(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing file {path}")
    return path


def read_text(path):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(need(path), "rt") as handle:
        return handle.read()


# liberty areas and sequential cells

def read_liberty(paths):
    area = {}
    sequential = set()
    cell_re = re.compile(r"^\s*cell\s*\(\s*\"?([A-Za-z0-9_]+)\"?\s*\)")
    area_re = re.compile(r"^\s*area\s*:\s*([0-9.eE+-]+)")
    seq_re = re.compile(r"^\s*(ff|latch|ff_bank|statetable)\s*\(")
    for path in paths:
        cell = None
        for line in read_text(path).splitlines():
            match = cell_re.match(line)
            if match:
                cell = match.group(1)
                continue
            if cell is None:
                continue
            match = area_re.match(line)
            if match and cell not in area:
                area[cell] = float(match.group(1))
            elif seq_re.match(line):
                sequential.add(cell)
    if not area:
        raise ReportError("no cell areas parsed from the liberty files")
    return area, sequential


# gate netlist

def strip_name(name):
    return name[1:] if name.startswith("\\") else name


def read_netlist(path):
    modules = {}
    ports = {}
    outputs = {}
    current = None
    inst = None
    module_re = re.compile(r"^module\s+(\S+)\s*\(")
    port_re = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+)\s*;")
    inst_re = re.compile(r"^  (\S+)\s+(\S+)\s*\($")
    q_re = re.compile(r"^\s+\.Q\((.*)\)$")
    for line in read_text(path).splitlines():
        match = module_re.match(line)
        if match:
            current = strip_name(match.group(1))
            modules[current] = []
            ports[current] = {}
            continue
        if current is None:
            continue
        if line.startswith("endmodule"):
            current = None
            continue
        match = port_re.match(line)
        if match:
            width = 1 if match.group(2) is None else abs(int(match.group(2)) - int(match.group(3))) + 1
            ports[current][strip_name(match.group(4))] = width
            continue
        match = inst_re.match(line)
        if match and match.group(1) not in ("assign", "wire", "reg"):
            inst = strip_name(match.group(2))
            modules[current].append((strip_name(match.group(1)), inst))
            continue
        match = q_re.match(line)
        if match and inst is not None:
            outputs[(current, inst)] = strip_name(match.group(1).strip()).replace(" ", "")
    if TOP not in modules:
        raise ReportError(f"module {TOP} not found in {path}")
    return modules, ports, outputs


def base_module(name):
    # "$paramod$hash\tnd_tmr_copy" and "tnd_tmr_copy$top.u.v" both name tnd_tmr_copy
    name = name.split("\\")[-1]
    return name.split("$")[0]


def unit_of(path):
    # units are the instances of the top, named without the u_ prefix
    if "." not in path:
        return "top"
    first = path.split(".")[0]
    return first[2:] if first.startswith("u_") else first


def walk(modules, module, path, copy, visit):
    for cell_type, inst in modules[module]:
        inst_path = f"{path}.{inst}" if path else inst
        if cell_type in modules:
            child_copy = inst_path if base_module(cell_type) == COPY_MODULE else copy
            visit(cell_type, inst_path + ".", True, child_copy, None)
            walk(modules, cell_type, inst_path, child_copy, visit)
        else:
            visit(cell_type, inst_path, False, copy, (module, inst))


# multipliers in the coarse netlist

def param_int(value):
    if isinstance(value, int):
        return value
    return int(value, 2) if set(value) <= {"0", "1", "x", "z"} else int(value)


def unpack(value, count, bits=16):
    word = param_int(value)
    return [(word >> (bits * index)) & ((1 << bits) - 1) for index in range(count)]


def wide_products(cell):
    kind = cell["type"]
    params = cell["parameters"]
    if kind == "$mul":
        return [(param_int(params["A_WIDTH"]), param_int(params["B_WIDTH"]))]
    if kind == "$macc_v2":
        count = param_int(params["NPRODUCTS"])
        if count == 0:
            return []
        return list(zip(unpack(params["A_WIDTHS"], count), unpack(params["B_WIDTHS"], count)))
    if kind == "$macc":
        raise ReportError("old-style $macc cell found; its encoding is not parsed")
    return []


def count_multipliers(json_path, top_unit):
    """Products wider than 8 by 8 as (unit, width a, width b, source file)."""
    with open(need(json_path)) as handle:
        design = json.load(handle)["modules"]
    local = defaultdict(list)
    children = defaultdict(list)
    for name, module in design.items():
        for cell_name, cell in module.get("cells", {}).items():
            if cell["type"] in design:
                children[name].append((strip_name(cell_name), cell["type"]))
            else:
                for width_a, width_b in wide_products(cell):
                    if width_a > 8 or width_b > 8:
                        src = cell.get("attributes", {}).get("src", "?")
                        local[name].append((width_a, width_b, src.split(":")[0]))
    tops = [name for name, module in design.items()
            if param_int(module.get("attributes", {}).get("top", "0"))]
    if len(tops) != 1:
        raise ReportError(f"expected one top module in {json_path}, found {tops}")
    found = []

    def gather(name, unit):
        found.extend((unit, *product) for product in local[name])
        for inst, child in children[name]:
            gather(child, unit_of(inst + ".") if unit is None else unit)

    # the top of a unit run is the unit itself
    if top_unit is None:
        found.extend(("top", *product) for product in local[tops[0]])
        for inst, child in children[tops[0]]:
            gather(child, unit_of(inst + "."))
    else:
        gather(tops[0], top_unit)
    return found


# timing

def read_summary(path, name, marks=()):
    """Startpoint, endpoint and slack of every line of a summary report."""
    paths = []
    header = False
    for number, line in enumerate(read_text(path).splitlines(), 1):
        text = line.strip()
        if not text or set(text) <= {"-"} or text == "No paths found." or text in marks:
            continue
        if re.fullmatch(r"Startpoint\s+Endpoint\s+Slack", text):
            header = True
            continue
        match = FAILING_LINE.fullmatch(text)
        if not match:
            raise ReportError(f"{name}:{number}: unparsed line '{line}'")
        paths.append((match.group(1), match.group(2), float(match.group(3))))
    if paths and not header:
        raise ReportError(f"{name} has paths but no Startpoint Endpoint Slack header")
    return paths


def read_timing(report_dir):
    text = read_text(os.path.join(report_dir, "sta_setup.txt"))
    for mark in ("STA_CORNER", "STA_PERIOD_PS", "STA_EXCLUDED_FROM", "STA_COMPLETE"):
        if mark not in text:
            raise ReportError(f"sta_setup.txt has no {mark} line")
    period = float(re.search(r"STA_PERIOD_PS\s+([0-9.]+)", text).group(1))
    wns = re.search(r"^wns max\s+(-?[0-9.]+)", text, re.M)
    tns = re.search(r"^tns max\s+(-?[0-9.]+)", text, re.M)
    worst = re.search(r"^worst slack max\s+(-?[0-9.]+)", text, re.M)
    if not wns or not tns or not worst:
        raise ReportError("sta_setup.txt has no wns, tns or worst slack figure")
    failing = read_summary(os.path.join(report_dir, "sta_failing.txt"), "sta_failing.txt")
    if (float(worst.group(1)) < 0) != bool(failing):
        raise ReportError(f"sta_failing.txt lists {len(failing)} paths for a worst slack of"
                          f" {worst.group(1)} ps")
    ends = read_summary(os.path.join(report_dir, "sta_endpoints.txt"), "sta_endpoints.txt")
    if not ends:
        raise ReportError("sta_endpoints.txt lists no path")
    crossing = None
    path = os.path.join(report_dir, "sta_crossing.txt")
    if os.path.isfile(path):
        text = read_text(path)
        if "CROSSING_COMPLETE" not in text:
            raise ReportError("sta_crossing.txt is incomplete")
        crossing = read_summary(path, "sta_crossing.txt", ("CROSSING_COMPLETE", "CROSSING_NONE"))
    return (period, float(worst.group(1)), float(wns.group(1)), float(tns.group(1)), failing,
            ends, crossing)


# flip-flop classes

def read_classes(path):
    rules = []
    for number, line in enumerate(read_text(path).splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 2 or fields[1] not in CLASSES:
            raise ReportError(f"{path}:{number}: expected 'register glob | class'")
        pattern = re.escape(fields[0]).replace(r"\*", ".*").replace("\\#", r"\d+").replace(r"\?", ".")
        rules.append((re.compile(pattern), fields[1], fields[0], number))
    return rules


def register_name(path):
    # drop the bit index and the flow's cell-type suffix
    path = re.sub(r"(^|\.)_\d+_$", r"\1<unnamed>", path)
    name = re.sub(r"\$_[A-Z0-9_]+_$", "", path)
    name = re.sub(r"\$[a-z]+\$.*$", "", name)
    return re.sub(r"\[\d+\]$", "", name)


def read_commits(work, results, prefix):
    """Commit of each unit's RTL: units.txt of an assembled run, else rtl_commit.txt."""
    commits = {}
    path = os.path.join(results, "units.txt")
    if os.path.isfile(path):
        for number, line in enumerate(read_text(path).splitlines(), 1):
            fields = line.split()
            if len(fields) != 3:
                raise ReportError(f"units.txt:{number}: expected 'unit commit folder'")
            commits[fields[0]] = fields[1]
        return commits
    path = os.path.join(work, "rtl_commit.txt")
    text = read_text(path).strip()
    if not text:
        raise ReportError(f"{path} is empty")
    commits[prefix[2:] if prefix else "top"] = text
    return commits


def short(name):
    return f"{name[:34]}...{name[-34:]}" if len(name) > 71 else name


def main():
    global TOP
    if len(sys.argv) not in (2, 3):
        print("usage: synth_report.py WORK_FOLDER [DESIGN]")
        return 1
    work = sys.argv[1]
    if len(sys.argv) == 3:
        TOP = sys.argv[2]
    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    flow = os.environ.get("FLOW_HOME")
    if not flow:
        raise ReportError("FLOW_HOME is not set")
    results = os.path.join(work, "results", "asap7", TOP, "base")
    reports = os.path.join(work, "reports", "asap7", TOP, "base")
    # a unit synthesized alone is named as in the full design
    prefix = "" if TOP == "tnd_top" else "u_" + TOP[len("tnd_"):]
    assembled = os.path.isfile(os.path.join(results, "units.txt"))
    target = ("make synth-assemble" if assembled else
              "make synth" if TOP == "tnd_top" else f"make synth-unit-{TOP[len('tnd_'):]}")

    # the timing reports are read first, so an unparsed line stops the run at once
    period, worst_slack, wns, tns, failing, ends, crossing = read_timing(reports)
    commits = read_commits(work, results, prefix)

    libs = sorted(glob.glob(os.path.join(flow, "platforms/asap7/lib/NLDM/*RVT_SS_nldm_*.lib*")))
    libs += sorted(glob.glob(os.path.join(flow, "platforms/asap7/lib/NLDM/fake*.lib")))
    area, sequential = read_liberty(libs)
    modules, ports, outputs = read_netlist(os.path.join(results, "1_2_yosys.v"))

    cells = defaultdict(int)
    cell_area = defaultdict(float)
    macros = []
    flops_in = defaultdict(int)
    flops_out = defaultdict(list)
    copy_flops = {}
    copy_width = {}
    reg_width = {}
    unknown = set()
    driven = {}
    # instances kept by a hierarchical run (SYNTH_HIERARCHICAL=1), register copies aside
    kept = set()
    by_instance = defaultdict(lambda: [0, 0.0, 0, 0])

    def owner(path):
        parts = path.split(".")
        for k in range(len(parts) - 1, 0, -1):
            if ".".join(parts[:k]) in kept:
                return ".".join(parts[:k])
        return parts[0]

    def visit(cell_type, path, is_module, copy, key):
        unit = unit_of(path)
        if is_module:
            path = path[:-1]
            base = base_module(cell_type)
            if base not in (COPY_MODULE, REG_MODULE):
                kept.add(path)
            if base == COPY_MODULE:
                copy_flops[path] = 0
                copy_width[path] = ports[cell_type].get("o_q")
            elif base == REG_MODULE:
                reg_width[path] = ports[cell_type].get("o_q")
            return
        if MACRO_SHAPE.match(cell_type):
            macros.append((unit, cell_type, path))
            return
        if cell_type not in area:
            unknown.add(cell_type)
            return
        cells[unit] += 1
        cell_area[unit] += area[cell_type]
        tally = by_instance[owner(path)]
        tally[0] += 1
        tally[1] += area[cell_type]
        if cell_type in sequential:
            tally[2 if copy is not None else 3] += 1
            if copy is not None:
                copy_flops[copy] += 1
                flops_in[unit] += 1
            else:
                flops_out[unit].append(path)
                net = outputs.get(key, "")
                if re.match(r"^_\d+_$", path.split(".")[-1]) and not re.match(r"^_\d+_", net):
                    driven[path] = re.sub(r"\[\d+\]$", "", net)

    walk(modules, TOP, prefix, None, visit)
    if unknown:
        raise ReportError(f"cells without a liberty area: {sorted(unknown)[:10]}")
    if not cells:
        raise ReportError("no standard cells found under the top")

    failures = []
    if TOP == "tnd_top" and cells["top"] > sum(cells.values()) // 2:
        failures.append("most cells sit in the top module, so the area by unit is not known")

    # triplicated registers: three copies, each as wide as its register
    groups = defaultdict(dict)
    for path, count in copy_flops.items():
        match = COPY_INDEX.match(path)
        if not match:
            failures.append(f"copy without a copy index: {path}")
            continue
        groups[match.group(1) + "[*]" + match.group(3)][int(match.group(2))] = (count, copy_width[path])
    voted = defaultdict(int)
    bad = []
    for reg, copies in sorted(groups.items()):
        width = reg_width.get(reg)
        if width is None:
            width = copies[min(copies)][1]
        if width is None:
            raise ReportError(f"no width for triplicated register {reg}")
        voted[unit_of(reg)] += width
        if sorted(copies) != [0, 1, 2] or any(count != width for count, _ in copies.values()):
            bad.append((reg, width, {index: count for index, (count, _) in copies.items()}))
    # a register kept as a module holds its copies below it
    missing = sorted(reg for reg in reg_width if not any(group.startswith(reg + ".") for group in groups))
    if not groups:
        failures.append("no triplicated register found in the netlist")

    # flip-flops that lost their names are known by the registers feeding them
    feeders = {}
    text = read_text(os.path.join(reports, "sta_unnamed.txt"))
    if "UNNAMED_COMPLETE" not in text:
        raise ReportError("sta_unnamed.txt is incomplete")
    lead = prefix + "." if prefix else ""
    for line in text.splitlines():
        if "|" in line:
            cell, sources = (field.strip() for field in line.split("|", 1))
            names = sorted({register_name(lead + name.replace("/", "."))
                            for name in re.findall(r"\{([^}]*)\}|(\S+)", sources) for name in name if name})
            feeders[lead + cell.replace("/", ".")] = ",".join(names) if names else "nothing"

    # flip-flops outside the copies by class
    rules = read_classes(os.path.join(root, "syn", "flop_classes.txt"))
    by_class = defaultdict(lambda: defaultdict(int))
    unclassified = []
    used = set()
    for unit, paths in flops_out.items():
        registers = defaultdict(int)
        for path in paths:
            name = register_name(path)
            if name.endswith("<unnamed>") and path in driven:
                # named by the net it drives when the flow dropped the register name
                name = name.replace("<unnamed>", f"<unnamed driving {driven[path]}>")
            elif name.endswith("<unnamed>"):
                if path not in feeders:
                    raise ReportError(f"unnamed flip-flop {path} missing from sta_unnamed.txt")
                name = name.replace("<unnamed>", f"<unnamed after {feeders[path]}>")
            registers[name] += 1
        for name, count in registers.items():
            rule = next((rule for rule in rules if rule[0].fullmatch(name)), None)
            if rule is None:
                unclassified.append((unit, name, count))
                found = "unclassified"
            else:
                used.add(rule[3])
                found = rule[1]
            by_class[unit][found] += count

    # a line that is the first match of no register is stale or shadowed by an
    # earlier line, and a unit run checks only the lines of its own unit
    own = "" if TOP == "tnd_top" else prefix + "."
    unused = [(number, glob_text) for _, _, glob_text, number in rules
              if glob_text.startswith(own) and number not in used]

    # SRAM macros and multipliers by unit
    macro_count = defaultdict(int)
    macro_bits = defaultdict(int)
    by_type = defaultdict(lambda: defaultdict(int))
    for unit, cell_type, _ in macros:
        depth, width = (int(value) for value in MACRO_SHAPE.match(cell_type).groups())
        macro_count[unit] += 1
        macro_bits[unit] += depth * width
        by_type[cell_type][unit] += 1
    mults = count_multipliers(os.path.join(results, "mem.json"), prefix[2:] if prefix else None)
    mult_count = defaultdict(int)
    for unit, *_ in mults:
        mult_count[unit] += 1

    # worst setup slack of the paths ending in each unit
    def place(name):
        if PORT.fullmatch(name):
            return "port"
        return unit_of(lead + name.replace("/", "."))

    worst_end = {}
    text = read_text(os.path.join(reports, "sta_units.txt"))
    if "UNITS_COMPLETE" not in text:
        raise ReportError("sta_units.txt is incomplete")
    for number, line in enumerate(text.splitlines(), 1):
        if line == "UNITS_COMPLETE":
            continue
        match = re.fullmatch(r"unit (\w+) (none|-?[0-9]+(?:\.[0-9]+)?)", line.strip())
        if not match:
            raise ReportError(f"sta_units.txt:{number}: unparsed line '{line}'")
        worst_end[match.group(1)] = None if match.group(2) == "none" else float(match.group(2))

    # the one table of the block
    units = sorted(unit for unit in set(cells) | set(macro_count) | set(mult_count)
                   if cells[unit] or macro_count[unit] or mult_count[unit])
    classes = ("data pipeline", "flop memory behind SECDED", "RAM model", "unclassified")
    print(f"Synthesis of {TOP} ({target}), ASAP7 slow corner, {1e6 / period:.0f} MHz")
    print()
    head = ("unit", "commit", "cells", "area um2", "macros", "SRAM bits", "mults", "TMR flops",
            "voted", "pipeline", "SECDED mem", "RAM model", "unclass", "slack ps")
    widths = (18, 13, 10, 12, 7, 11, 6, 10, 8, 9, 11, 10, 8, 9)
    print("".join(f"{h:<{w}}" if k < 2 else f"{h:>{w}}" for k, (h, w) in enumerate(zip(head, widths))))

    def row(name, commit, values, slack):
        cols = [name, commit] + [f"{v:,.1f}" if isinstance(v, float) else f"{v:,}" for v in values]
        cols.append("none" if slack is None else f"{slack:+.1f}")
        print("".join(f"{c:<{w}}" if k < 2 else f"{c:>{w}}" for k, (c, w) in enumerate(zip(cols, widths))))

    for unit in units:
        commit = commits.get(unit)
        if commit is None:
            raise ReportError(f"no commit recorded for unit {unit}")
        row(unit, commit, [cells[unit], cell_area[unit], macro_count[unit], macro_bits[unit],
                           mult_count[unit], flops_in[unit], voted[unit]]
            + [by_class[unit][cls] for cls in classes], worst_end.get(unit))
    row("total", "", [sum(cells.values()), sum(cell_area.values()), sum(macro_count.values()),
                      sum(macro_bits.values()), len(mults), sum(flops_in.values()), sum(voted.values())]
        + [sum(by_class[unit][cls] for unit in units) for cls in classes], worst_slack)
    print()
    print("Area is the standard cells without the macros. TMR flops are the flip-flops inside")
    print("the triplicated copies, voted is the width of their registers, and the four columns")
    print("after it are the flip-flops outside the copies by class (syn/flop_classes.txt).")
    print("Slack is the worst setup slack of the paths ending in the unit, total for the block.")

    if TOP != "tnd_top" and len(by_instance) > 1:
        print()
        print("Kept instances, each without the kept instances below it")
        print(f"  {'instance':<48}{'cells':>10}{'area um2':>12}{'TMR flops':>11}{'other':>9}")
        for name, (count, size, inside_copies, outside) in sorted(by_instance.items()):
            print(f"  {short(name):<48}{count:>10,}{size:>12,.1f}{inside_copies:>11,}{outside:>9,}")

    # limits
    total_bits = sum(macro_bits.values())
    inside = sum(flops_in.values())
    print()
    print("Limits")
    print(f"  SRAM bits            {total_bits:>12,}  limit {SRAM_LIMIT:,}")
    print(f"  multipliers > 8x8    {len(mults):>12,}  limit {MULT_LIMIT}")
    print(f"  flops in copies      {inside:>12,}  three times the voted width {3 * sum(voted.values()):,}")
    print(f"  worst setup slack    {worst_slack:>12.1f}  ps, wns {wns:.1f} ps, tns {tns:.1f} ps,"
          f" failing endpoints {len(failing):,}")
    if not macros and TOP == "tnd_top":
        failures.append("no SRAM macro found in the netlist")
    if total_bits > SRAM_LIMIT:
        failures.append(f"SRAM bits {total_bits:,} over the limit")
    if len(mults) > MULT_LIMIT:
        failures.append(f"{len(mults)} multipliers over the limit")
    for reg, width, counts in bad[:20]:
        print(f"  MISMATCH {reg}: width {width}, copy flops {counts}")
    for reg in missing[:20]:
        print(f"  NO COPIES {reg}")
    if bad or missing or inside != 3 * sum(voted.values()):
        failures.append("triplicated flop count is not three times the voted width")
    if wns < 0:
        failures.append(f"setup fails by {-wns:.1f} ps")

    print()
    print("SRAM macros")
    for cell_type in sorted(by_type):
        depth, width = (int(value) for value in MACRO_SHAPE.match(cell_type).groups())
        count = sum(by_type[cell_type].values())
        where = ", ".join(f"{unit} {n}" for unit, n in sorted(by_type[cell_type].items()))
        print(f"  {cell_type:<20}{count:>4} x {depth * width:>6,} = {count * depth * width:>9,} bits  ({where})")
    if not macros:
        print("  none")

    print()
    print("Multipliers wider than 8x8, coarse netlist of each run (mem.json)")
    by_file = defaultdict(int)
    for unit, _, _, src in mults:
        # source paths are written relative to the work folder of the run
        by_file[(unit, re.sub(r"^.*?(rtl/)", r"\1", src))] += 1
    for (unit, src), count in sorted(by_file.items()):
        print(f"  {count:>3}  {unit:<18}{src}")
    if not mults:
        print("  none")

    # worst paths from one unit to another
    print()
    print("Worst setup paths between units, by start and end unit")
    if crossing is None:
        raise ReportError("sta_crossing.txt is missing")
    pairs = {}
    for start, end, slack in crossing:
        key = (place(start), place(end))
        if key[0] == key[1]:
            continue
        if key not in pairs or slack < pairs[key][0]:
            pairs[key] = (slack, start, end)
    if TOP != "tnd_top":
        print("  a unit alone has no paths between units")
    elif not pairs:
        raise ReportError("no path between units found in sta_crossing.txt")
    for (source, sink), (slack, start, end) in sorted(pairs.items(), key=lambda item: item[1][0])[:60]:
        print(f"  {slack:>8.1f} ps  {source:>18} -> {sink:<18} {short(start)} -> {short(end)}")

    print()
    print("Worst setup paths")
    for start, end, slack in sorted(ends, key=lambda path: path[2])[:20]:
        print(f"  {slack:>8.1f} ps  {short(start)} -> {short(end)}")

    if failing:
        print()
        print("Failing endpoints by startpoint register")
        worst = defaultdict(lambda: [0, 0.0])
        for start, _, slack in failing:
            start = lead + start.replace("/", ".")
            start = re.sub(r"\.(CLK|Q|QN)$", "", start)
            key = (unit_of(start), register_name(start))
            worst[key][0] += 1
            worst[key][1] = min(worst[key][1], slack)
        for (unit, start), (count, slack) in sorted(worst.items(), key=lambda item: item[1][1])[:40]:
            print(f"  {slack:>8.1f} ps {count:>6} endpoints  {unit:<18}{short(start)}")

    if unclassified:
        print()
        print("Registers outside the copies that match no line of syn/flop_classes.txt")
        for unit, name, count in sorted(unclassified)[:60]:
            print(f"  {count:>6}  {unit:<18}{name}")
        failures.append(f"{len(unclassified)} registers outside the copies have no class")

    if unused:
        print()
        print("Lines of syn/flop_classes.txt that are the first match of no register")
        for number, glob_text in unused[:60]:
            print(f"  {number:>6}  {glob_text}")
        failures.append(f"{len(unused)} lines of syn/flop_classes.txt match no register")

    if failures:
        print("\nFAIL")
        for failure in failures:
            print(f"  {failure}")
        return 1
    print("\nPASS")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, KeyError, ValueError, AttributeError) as error:
        print(f"synth_report: {error}")
        sys.exit(2)
