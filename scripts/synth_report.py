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


def count_multipliers(json_path):
    with open(need(json_path)) as handle:
        design = json.load(handle)["modules"]
    local = defaultdict(list)
    children = defaultdict(list)
    for name, module in design.items():
        for cell_name, cell in module.get("cells", {}).items():
            if cell["type"] in design:
                children[name].append(cell["type"])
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

    def gather(name):
        found.extend(local[name])
        for child in children[name]:
            gather(child)

    gather(tops[0])
    return found


# timing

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
    failing = []
    header = False
    for number, line in enumerate(read_text(os.path.join(report_dir, "sta_failing.txt")).splitlines(), 1):
        text = line.strip()
        if not text or set(text) <= {"-"} or text == "No paths found.":
            continue
        if re.fullmatch(r"Startpoint\s+Endpoint\s+Slack", text):
            header = True
            continue
        match = FAILING_LINE.fullmatch(text)
        if not match:
            raise ReportError(f"sta_failing.txt:{number}: unparsed line '{line}'")
        failing.append((match.group(1), match.group(2), float(match.group(3))))
    if failing and not header:
        raise ReportError("sta_failing.txt has paths but no Startpoint Endpoint Slack header")
    if (float(worst.group(1)) < 0) != bool(failing):
        raise ReportError(f"sta_failing.txt lists {len(failing)} paths for a worst slack of"
                          f" {worst.group(1)} ps")
    return period, float(worst.group(1)), float(wns.group(1)), float(tns.group(1)), failing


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
        rules.append((re.compile(pattern), fields[1]))
    return rules


def register_name(path):
    # drop the bit index and the flow's cell-type suffix
    path = re.sub(r"(^|\.)_\d+_$", r"\1<unnamed>", path)
    name = re.sub(r"\$_[A-Z0-9_]+_$", "", path)
    name = re.sub(r"\$[a-z]+\$.*$", "", name)
    return re.sub(r"\[\d+\]$", "", name)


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

    # the timing reports are read first, so an unparsed line stops the run at once
    period, worst_slack, wns, tns, failing = read_timing(reports)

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

    def visit(cell_type, path, is_module, copy, key):
        unit = unit_of(path)
        if is_module:
            path = path[:-1]
            base = base_module(cell_type)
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
        if cell_type in sequential:
            if copy is not None:
                copy_flops[copy] += 1
                flops_in[unit] += 1
            else:
                flops_out[unit].append(path)
                net = outputs.get(key, "")
                if re.match(r"^_\d+_$", path.split(".")[-1]) and not re.match(r"^_\d+_", net):
                    driven[path] = re.sub(r"\[\d+\]$", "", net)

    # a unit synthesized alone is named as in the full design
    prefix = "" if TOP == "tnd_top" else "u_" + TOP[len("tnd_"):]
    walk(modules, TOP, prefix, None, visit)
    if unknown:
        raise ReportError(f"cells without a liberty area: {sorted(unknown)[:10]}")
    if not cells:
        raise ReportError("no standard cells found under the top")

    failures = []
    if cells["top"] > sum(cells.values()) // 2:
        failures.append("most cells sit in the top module, so the area by unit is not known")

    # standard cells by unit
    units = sorted(unit for unit in set(cells) | set(flops_in) | set(flops_out)
                   if cells[unit] or flops_in[unit] or flops_out[unit])
    print("Standard cells by unit (slow-corner liberty areas, um^2)")
    print(f"  {'unit':<24}{'cells':>10}{'area':>12}")
    for unit in units:
        print(f"  {unit:<24}{cells[unit]:>10,}{cell_area[unit]:>12,.1f}")
    print(f"  {'total':<24}{sum(cells.values()):>10,}{sum(cell_area.values()):>12,.1f}")

    # SRAM macros
    print("\nSRAM macros")
    by_type = defaultdict(lambda: defaultdict(int))
    for unit, cell_type, _ in macros:
        by_type[cell_type][unit] += 1
    total_bits = 0
    for cell_type in sorted(by_type):
        depth, width = (int(value) for value in MACRO_SHAPE.match(cell_type).groups())
        count = sum(by_type[cell_type].values())
        bits = count * depth * width
        total_bits += bits
        where = ", ".join(f"{unit} {n}" for unit, n in sorted(by_type[cell_type].items()))
        print(f"  {cell_type:<20}{count:>4} x {depth * width:>6,} = {bits:>9,} bits  ({where})")
    print(f"  SRAM bits {total_bits:,} (limit {SRAM_LIMIT:,})")
    if not macros and TOP == "tnd_top":
        failures.append("no SRAM macro found in the netlist")
    if not macros:
        print("  no macros in this netlist")
    if total_bits > SRAM_LIMIT:
        failures.append(f"SRAM bits {total_bits:,} over the limit")

    # multipliers
    mults = count_multipliers(os.path.join(results, "mem.json"))
    by_file = defaultdict(int)
    for _, _, src in mults:
        # source paths are written relative to the work folder
        by_file[os.path.relpath(os.path.join(work, src), root)] += 1
    print("\nMultipliers wider than 8x8 in the synthesis run (coarse netlist mem.json)")
    for src in sorted(by_file):
        print(f"  {by_file[src]:>3}  {src}")
    print(f"  multipliers {len(mults)} (limit {MULT_LIMIT})")
    if len(mults) > MULT_LIMIT:
        failures.append(f"{len(mults)} multipliers over the limit")

    # triplicated registers
    groups = defaultdict(dict)
    for path, count in copy_flops.items():
        match = COPY_INDEX.match(path)
        if not match:
            failures.append(f"copy without a copy index: {path}")
            continue
        groups[match.group(1) + "[*]" + match.group(3)][int(match.group(2))] = (count, copy_width[path])
    voted = 0
    bad = []
    for reg, copies in sorted(groups.items()):
        width = reg_width.get(reg)
        if width is None:
            width = copies[min(copies)][1]
        if width is None:
            raise ReportError(f"no width for triplicated register {reg}")
        voted += width
        if sorted(copies) != [0, 1, 2] or any(count != width for count, _ in copies.values()):
            bad.append((reg, width, {index: count for index, (count, _) in copies.items()}))
    missing = sorted(set(reg_width) - set(groups))
    inside = sum(flops_in.values())
    print("\nTriplicated registers")
    print(f"  registers {len(groups):,}, voted width {voted:,} bits, flops in copies {inside:,}"
          f" (three times the voted width is {3 * voted:,})")
    for reg, width, counts in bad[:20]:
        print(f"  MISMATCH {reg}: width {width}, copy flops {counts}")
    for reg in missing[:20]:
        print(f"  NO COPIES {reg}")
    if not groups:
        failures.append("no triplicated register found in the netlist")
    if bad or missing or inside != 3 * voted:
        failures.append("triplicated flop count is not three times the voted width")

    # flip-flops by unit
    print("\nFlip-flops by unit")
    print(f"  {'unit':<24}{'in copies':>12}{'outside':>12}")
    for unit in units:
        print(f"  {unit:<24}{flops_in[unit]:>12,}{len(flops_out[unit]):>12,}")
    print(f"  {'total':<24}{inside:>12,}{sum(len(v) for v in flops_out.values()):>12,}")

    # flip-flops that lost their names are known by the registers feeding them
    feeders = {}
    text = read_text(os.path.join(reports, "sta_unnamed.txt"))
    if "UNNAMED_COMPLETE" not in text:
        raise ReportError("sta_unnamed.txt is incomplete")
    for line in text.splitlines():
        if "|" in line:
            cell, sources = (field.strip() for field in line.split("|", 1))
            lead = prefix + "." if prefix else ""
            names = sorted({register_name(lead + name.replace("/", "."))
                            for name in re.findall(r"\{([^}]*)\}|(\S+)", sources) for name in name if name})
            feeders[lead + cell.replace("/", ".")] = ",".join(names) if names else "nothing"

    # flip-flops outside the copies, by register and class
    rules = read_classes(os.path.join(root, "syn", "flop_classes.txt"))
    print("\nFlip-flops outside the copies")
    unclassified = []
    for unit in units:
        registers = defaultdict(int)
        for path in flops_out[unit]:
            name = register_name(path)
            if name.endswith("<unnamed>") and path in driven:
                # named by the net it drives when the flow dropped the register name
                name = name.replace("<unnamed>", f"<unnamed driving {driven[path]}>")
            elif name.endswith("<unnamed>"):
                if path not in feeders:
                    raise ReportError(f"unnamed flip-flop {path} missing from sta_unnamed.txt")
                name = name.replace("<unnamed>", f"<unnamed after {feeders[path]}>")
            registers[name] += 1
        if not registers:
            continue
        print(f"  {unit}")
        for name, count in sorted(registers.items()):
            found = next((cls for pattern, cls in rules if pattern.fullmatch(name)), None)
            if found is None:
                unclassified.append(f"{unit} {name}")
                found = "UNCLASSIFIED"
            print(f"    {count:>6}  {found:<28}{name}")
    if unclassified:
        failures.append(f"{len(unclassified)} registers outside the copies have no class")

    # timing
    print(f"\nSetup timing, slow corner, {1e6 / period:.0f} MHz, data pins,"
          " paths from i_rst_n excluded before placement")
    print(f"  worst slack {worst_slack:.1f} ps, wns {wns:.1f} ps, tns {tns:.1f} ps,"
          f" failing endpoints {len(failing):,}")
    worst = defaultdict(lambda: [0, 0.0])
    for start, _, slack in failing:
        start = (prefix + "." if prefix else "") + start.replace("/", ".")
        start = re.sub(r"\.(CLK|Q|QN)$", "", start)
        key = (unit_of(start), register_name(start))
        worst[key][0] += 1
        worst[key][1] = min(worst[key][1], slack)
    for (unit, start), (count, slack) in sorted(worst.items(), key=lambda item: item[1][1])[:40]:
        print(f"  {slack:>8.1f} ps {count:>6} endpoints  {unit:<22}{start}")
    if wns < 0:
        failures.append(f"setup fails by {-wns:.1f} ps")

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
