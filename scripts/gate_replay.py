#!/usr/bin/env python3
"""Recorder binds and replay ports of the gate-level check, from the port tables in dv/gate."""
import os
import re
import sys

CLOCK_RESET = ("i_clk", "i_rst_n")


def fail(message):
    print(f"gate: {message}", file=sys.stderr)
    sys.exit(1)


class Port:
    def __init__(self, name, check, delay):
        self.name = name
        self.check = check
        self.delay = delay
        self.width = None
        self.low = None


def read_table(path):
    if not os.path.exists(path):
        fail(f"{path} is missing")
    unit = os.path.basename(path).removesuffix(".ports")
    inputs, outputs = [], []
    with open(path, encoding="utf-8") as f:
        for number, line in enumerate(f, 1):
            fields = line.split("#")[0].split()
            if not fields:
                continue
            if len(fields) not in (2, 3) or (len(fields) == 3 and not fields[2].isdigit()):
                fail(f"unparsed line {number} of {path}: {line.strip()}")
            name, check = fields[:2]
            port = Port(name, check, int(fields[2]) if len(fields) == 3 else 0)
            if check == "input":
                inputs.append(port)
            else:
                outputs.append(port)
    if not outputs:
        fail(f"{path} names no output")
    names = {p.name for p in inputs + outputs}
    for port in outputs:
        if port.check not in ("control", "valid") and port.check not in names:
            fail(f"{path}: {port.name} is qualified by {port.check}, which is no port")
        if port.delay and port.check in ("control", "valid"):
            fail(f"{path}: a delay is given for {port.name}, which has no qualifier")
    return unit, inputs, outputs


# recorder bound into every unit with a table, for the top testbench
def bind(paths):
    for path in paths:
        unit, inputs, outputs = read_table(path)
        ports = inputs + outputs
        flags = [p for p in outputs if p.check == "valid"]
        flag_bits = [f"{p.name}.valid" for p in flags] or ["1'b0"]
        print(f"bind tnd_{unit} tnd_gate_dump #(")
        print(f"    .UNIT  (\"{unit}\"),")
        print(f"    .N_PORT({len(ports)}),")
        print(f"    .IN_W  ({' + '.join(f'$bits({p.name})' for p in inputs) or '1'}),")
        print(f"    .OUT_W ({' + '.join(f'$bits({p.name})' for p in outputs)}),")
        print(f"    .FLAG_W({len(flag_bits)})")
        print(") u_gate_dump (")
        print("    .i_clk   (i_clk),")
        print("    .i_rst_n (i_rst_n),")
        widths = ", ".join("16'($bits(" + p.name + "))" for p in ports)
        print(f"    .i_widths({{{widths}}}),")
        in_names = ", ".join(p.name for p in inputs) or "1'b0"
        print(f"    .i_in    ({{{in_names}}}),")
        print(f"    .i_out   ({{{', '.join(p.name for p in outputs)}}}),")
        print(f"    .i_flag  ({{{', '.join(flag_bits)}}})")
        print(");")
        print()


def netlist_ports(path, module):
    if not os.path.exists(path):
        fail(f"{path} is missing")
    ports = {}
    inside = False
    with open(path, encoding="utf-8") as f:
        for line in f:
            if not inside:
                inside = re.match(rf"module \\?{re.escape(module)}\s*\(", line) is not None
                continue
            if line.startswith("endmodule"):
                return ports
            match = re.match(r"\s*(input|output)\s+(?:\[(\d+):0\]\s+)?(\w+)\s*;", line)
            if match:
                ports[match.group(3)] = (match.group(1), int(match.group(2) or 0) + 1)
    fail(f"no module {module} in {path}")


def trace_widths(path, unit):
    if not os.path.exists(path):
        fail(f"{path} is missing")
    with open(path, encoding="utf-8") as f:
        fields = f.readline().split()
    if len(fields) < 3 or fields[:2] != ["ports", unit] or not all(w.isdigit() for w in fields[2:]):
        fail(f"{path} does not begin with the port widths of {unit}")
    return [int(w) for w in fields[2:]]


def place(ports):
    low = sum(p.width for p in ports)
    for port in ports:
        low -= port.width
        port.low = low
    return sum(p.width for p in ports)


# widths, instance and compare masks of one unit, included by dv/gate/tb_gate.v
def replay(table, netlist, trace, folder):
    unit, inputs, outputs = read_table(table)
    module = f"tnd_{unit}"
    found = netlist_ports(netlist, module)
    for name in CLOCK_RESET:
        if found.pop(name, None) != ("input", 1):
            fail(f"{module} in {netlist} has no one-bit input {name}")
    recorded = trace_widths(trace, unit)
    if len(recorded) != len(inputs) + len(outputs):
        fail(f"{trace} holds {len(recorded)} port widths, {table} names {len(inputs) + len(outputs)}")
    for port, width in zip(inputs + outputs, recorded):
        direction = "input" if port in inputs else "output"
        if found.get(port.name) != (direction, width):
            fail(f"{port.name} is {found.get(port.name)} in the netlist, {direction} of {width} bits "
                 "in the RTL")
        port.width = found.pop(port.name)[1]
    if found:
        fail(f"{table} lacks the netlist ports {', '.join(sorted(found))}")

    in_width = place(inputs) if inputs else 1
    out_width = place(outputs)
    by_name = {p.name: p for p in inputs + outputs}
    flags = [p for p in outputs if p.check == "valid"]

    with open(os.path.join(folder, "gate_widths.vh"), "w", encoding="utf-8") as f:
        f.write(f"localparam IN_W = {in_width};\n")
        f.write(f"localparam OUT_W = {out_width};\n")
        f.write(f"localparam FLAG_W = {max(len(flags), 1)};\n")
    lines = []
    emit = lines.append

    emit(f"{module} u_dut (")
    connections = [("i_clk", "clk"), ("i_rst_n", "rst_n")]
    connections += [(p.name, f"in_r[{p.low + p.width - 1}:{p.low}]") for p in inputs]
    connections += [(p.name, f"out[{p.low + p.width - 1}:{p.low}]") for p in outputs]
    emit(",\n".join(f"    .{name}({signal})" for name, signal in connections))
    emit(");")
    emit("")

    # a qualifier is a one-bit port or the valid bit of an output, now or some cycles earlier
    def source_bit(name):
        source = by_name[name]
        if source.check != "valid" and source.width != 1:
            fail(f"{name} qualifies data but is neither one bit wide nor a valid port")
        vector = "exp_in" if source in inputs else "exp_out"
        return f"{vector}[{source.low + source.width - 1}]"

    def qualifier_bit(port):
        if port.delay == 0:
            return source_bit(port.check)
        return f"history_{port.check}[{port.delay - 1}]"

    delays = {}
    for port in outputs:
        if port.check not in ("control", "valid"):
            delays[port.check] = max(delays.get(port.check, 0), port.delay)
    for name, depth in sorted(delays.items()):
        if depth == 0:
            continue
        emit(f"reg [{depth - 1}:0] history_{name} = 0;")
        if depth == 1:
            emit(f"always @(posedge clk) history_{name} <= {source_bit(name)};")
        else:
            emit(f"always @(posedge clk) history_{name} <= {{history_{name}[{depth - 2}:0], {source_bit(name)}}};")
    emit("")

    control = []
    care = []
    for port in outputs:
        if port.check == "control":
            control.append(f"{{{port.width}{{1'b1}}}}")
            care.append(f"{{{port.width}{{1'b1}}}}")
        elif port.check == "valid":
            control.append(f"1'b1, {{{port.width - 1}{{1'b0}}}}" if port.width > 1 else "1'b1")
            care.append(f"1'b1, {{{port.width - 1}{{exp_out[{port.low + port.width - 1}]}}}}"
                        if port.width > 1 else "1'b1")
        else:
            control.append(f"{{{port.width}{{1'b0}}}}")
            care.append(f"{{{port.width}{{{qualifier_bit(port)}}}}}")
    emit(f"wire [OUT_W-1:0] control = {{{', '.join(control)}}};")
    emit(f"wire [OUT_W-1:0] care = {{{', '.join(care)}}};")
    tops = [f"exp_out[{p.low + p.width - 1}]" for p in flags] or ["1'b0"]
    emit(f"wire [FLAG_W-1:0] flag_at_top = {{{', '.join(tops)}}};")
    emit("")
    emit("task show_ports(input [OUT_W-1:0] value);")
    emit("  begin")
    for port in outputs:
        emit(f"    $display(\"    {port.name:<20} %h\", value[{port.low + port.width - 1}:{port.low}]);")
    emit("  end")
    emit("endtask")

    with open(os.path.join(folder, "gate_unit.vh"), "w", encoding="utf-8") as f:
        f.write("\n".join(lines) + "\n")


def main():
    if len(sys.argv) >= 3 and sys.argv[1] == "bind":
        bind(sys.argv[2:])
    elif len(sys.argv) == 6 and sys.argv[1] == "replay":
        replay(*sys.argv[2:])
    else:
        fail("usage: gate_replay.py bind TABLE... | replay TABLE NETLIST TRACE FOLDER")


if __name__ == "__main__":
    main()
