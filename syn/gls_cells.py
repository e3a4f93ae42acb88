#!/usr/bin/env python3
# =============================================================================
# gls_cells.py : two-state cell functions for Verilator
# =============================================================================

import argparse
import itertools
import re
import sys

# The platform models keep each flop in a UDP with a notifier input, so
# Verilator gives every flop a trigger of its own, and inlining a module of
# 60,000 cell instances took Verilator two minutes of its three. Each cell is
# written out in place instead, as one assignment per output and one process
# per flop or latch, from the function section of its platform model. Timing
# checks and unknown handling are dropped. A flop whose set and reset are
# both asserted differs from the UDP when one of them is released first,
# which the netlists never do, because each flop ties one of them high.

MODULE = re.compile(r"^module\s+(\w+)\s*\((.*?)\);(.*?)^endmodule", re.M | re.S)
PORTS = re.compile(r"^\s*(input|output)\s+([^;]*);", re.M)
GATE = re.compile(r"^\s*(and|or|xor|nand|nor|xnor|not|buf)\s*\((.*)\);\s*$")
UDP = re.compile(r"^\s*(altos_\w+)\s*\((.*)\);\s*$")
CONSTANT = re.compile(r"^\d*'[bhd][0-9a-fA-F]+$")

# State UDPs: kind and the role of each argument. Argument 1 is the notifier
# and the last one of a flop the clock check, both left out.
STATE_UDPS = {
    "altos_dff": ("dff", ("q", None, "clk", "d", None)),
    "altos_dff_r": ("dff", ("q", None, "clk", "d", "r", None)),
    "altos_dff_s": ("dff", ("q", None, "clk", "d", "s", None)),
    "altos_dff_sr_0": ("dff", ("q", None, "clk", "d", "s", "r", None)),
    "altos_dff_sr_1": ("dff_s_first", ("q", None, "clk", "d", "s", "r", None)),
    "altos_latch": ("latch", ("q", None, "clk", "d")),
}
ERROR_UDPS = ("altos_dff_err", "altos_dff_r_err", "altos_dff_s_err", "altos_dff_sr_err")
OPERATORS = {"and": "&", "or": "|", "xor": "^", "nand": "&", "nor": "|", "xnor": "^"}
ASYNC_PINS = ("SETN", "RESETN")
CHECK_STEPS = 400


# -----------------------------------------------------------------------------
# Cell functions
# -----------------------------------------------------------------------------
# An expression is a tuple: ("pin", name), ("const", text), ("state", index),
# ("not", expression) or ("op", operator, [expressions]).

def cell_function(name, body):
    inputs, outputs = [], []
    for match in PORTS.finditer(body):
        names = [item.strip() for item in match.group(2).split(",")]
        (inputs if match.group(1) == "input" else outputs).extend(names)

    drivers = {pin: ("pin", pin) for pin in inputs}
    states = []
    for line in body.split("\n"):
        text = line.strip()
        if text.startswith("// Timing") or text.startswith("specify"):
            break
        match = GATE.match(line)
        if match:
            gate, terminals = match.group(1), [t.strip() for t in match.group(2).split(",")]
            drivers[terminals[0]] = (gate, terminals[1:])
            continue
        match = UDP.match(line)
        if match:
            udp, terminals = match.group(1), [t.strip() for t in match.group(2).split(",")]
            if udp in ERROR_UDPS:
                continue
            if udp not in STATE_UDPS:
                sys.exit(f"gls_cells: {name}: no function for {udp}")
            kind, roles = STATE_UDPS[udp]
            if len(terminals) != len(roles):
                sys.exit(f"gls_cells: {name}: {udp} takes {len(roles)} arguments")
            pins = {role: terminal for role, terminal in zip(roles, terminals) if role}
            drivers[pins.pop("q")] = ("state", len(states))
            states.append((kind, pins))

    def resolve(net, depth=0):
        if depth > 50:
            sys.exit(f"gls_cells: {name}: loop through {net}")
        if CONSTANT.match(net):
            return ("const", net)
        if net.startswith("delayed_") and net not in drivers:
            return resolve(net[len("delayed_"):], depth + 1)
        if net not in drivers:
            sys.exit(f"gls_cells: {name}: {net} has no driver")
        driver = drivers[net]
        if driver[0] in ("pin", "state"):
            return driver
        gate, terms = driver
        args = [resolve(term, depth + 1) for term in terms]
        if gate == "buf":
            return args[0]
        if gate == "not":
            return ("not", args[0])
        expression = ("op", OPERATORS[gate], args)
        return ("not", expression) if gate in ("nand", "nor", "xnor") else expression

    return {
        "inputs": inputs,
        "outputs": outputs,
        "assigns": {pin: resolve(pin) for pin in outputs},
        "states": [(kind, {role: resolve(net) for role, net in pins.items()}) for kind, pins in states],
    }


def read_cells(paths):
    cells = {}
    for path in paths:
        with open(path) as handle:
            text = handle.read()
        for match in MODULE.finditer(text):
            name = match.group(1)
            if name in cells:
                sys.exit(f"gls_cells: {name} defined twice")
            cells[name] = cell_function(name, match.group(3))
    return cells


# -----------------------------------------------------------------------------
# One cell instance written out
# -----------------------------------------------------------------------------
def net_text(net):
    """Escaped identifiers end in a space."""
    return net + " " if net.startswith("\\") and not net.endswith(" ") else net


def expand(cell, instance, connections, states):
    """Lines that replace one instance. connections maps each pin to its net,
    empty when the pin is left open, and states counts the flops and latches
    of the module, which are named _s<count>_ to keep the C++ small."""
    state_names = [f"_s{next(states)}_" for _ in cell["states"]]

    def output(index):
        """A set or reset drives the output while it is asserted, as in the
        UDP, and not only from its edge. In two states a reset that is low
        from time zero has no edge before the first clock."""
        kind, pins = cell["states"][index]
        order = ("s", "r") if kind == "dff_s_first" else ("r", "s")
        text = state_names[index]
        for role in reversed(order):
            if role in pins:
                value = "1'b1" if role == "s" else "1'b0"
                text = f"({render(pins[role])} ? {value} : {text})"
        return text

    def render(expression):
        kind = expression[0]
        if kind == "pin":
            net = connections.get(expression[1], "")
            if not net:
                sys.exit(f"gls_cells: input {expression[1]} of {instance} is open")
            return net_text(net)
        if kind == "const":
            return expression[1]
        if kind == "state":
            return output(expression[1])
        if kind == "not":
            return f"~({render(expression[1])})"
        return "(" + f" {expression[1]} ".join(render(arg) for arg in expression[2]) + ")"

    def event(expression):
        """Edge of a clock, set or reset, or None for a constant pin."""
        edge = "posedge"
        if expression[0] == "not":
            edge, expression = "negedge", expression[1]
        if expression[0] != "pin":
            sys.exit(f"gls_cells: {instance}: clock or reset is not a pin")
        net = connections.get(expression[1], "")
        if CONSTANT.match(net.strip()):
            return None
        return f"{edge} {render(expression)}"

    lines = []
    for index, (kind, pins) in enumerate(cell["states"]):
        state = state_names[index]
        lines.append(f"  reg {state};")
        if kind == "latch":
            lines.append(f"  always @(*) if ({render(pins['clk'])}) {state} = {render(pins['d'])};")
            continue
        events = [event(pins[role]) for role in ("clk", "s", "r") if role in pins]
        lines.append(f"  always @({' or '.join(e for e in events if e)})")
        order = ("s", "r") if kind == "dff_s_first" else ("r", "s")
        first = True
        for role in order:
            if role in pins:
                value = "1'b1" if role == "s" else "1'b0"
                lines.append(f"    {'if' if first else 'else if'} ({render(pins[role])}) {state} <= {value};")
                first = False
        lines.append(f"    {'' if first else 'else '}{state} <= {render(pins['d'])};")
    for pin in cell["outputs"]:
        net = connections.get(pin, "")
        if net:
            lines.append(f"  assign {net_text(net)} = {render(cell['assigns'][pin])};")
    return lines


def cell_modules(cells, suffix):
    """Each cell as a module of its own, for the glue netlist and the check."""
    out = []
    for name, cell in cells.items():
        ports = cell["outputs"] + cell["inputs"]
        out.append(f"module {name}{suffix} ({', '.join(ports)});")
        if cell["inputs"]:
            out.append(f"  input {', '.join(cell['inputs'])};")
        out.append(f"  output {', '.join(cell['outputs'])};")
        out.extend(expand(cell, name, {pin: pin for pin in ports}, itertools.count()))
        out.append("endmodule")
        out.append("")
    return "\n".join(out)


# -----------------------------------------------------------------------------
# Comparison with the platform models
# -----------------------------------------------------------------------------
def check_bench(cells, suffix):
    """Icarus testbench that drives each platform model and its written-out
    function alike and compares their outputs wherever the platform's is
    known. Combinational cells see every input value, cells with a clock a
    random sequence in which data and clock never change together and at
    most one of set and reset is asserted."""
    lines = ["`timescale 1ns/10ps", "", "module qm_gls_cells_tb;", "  integer step;",
             "  integer value;", "  integer compared;", "  integer failed;",
             "  integer bad = 0;", "  integer total = 0;", ""]
    body = ["  initial begin"]
    for index, (name, cell) in enumerate(cells.items()):
        inputs, outputs = cell["inputs"], cell["outputs"]
        prefix = f"c{index}"
        lines.append(f"  reg [{max(len(inputs), 1) - 1}:0] {prefix}_in;")
        lines.append(f"  wire [{len(outputs) - 1}:0] {prefix}_ref;")
        lines.append(f"  wire [{len(outputs) - 1}:0] {prefix}_flat;")
        pins_in = [f".{pin}({prefix}_in[{bit}])" for bit, pin in enumerate(inputs)]
        for role in ("ref", "flat"):
            pins_out = [f".{pin}({prefix}_{role}[{bit}])" for bit, pin in enumerate(outputs)]
            model = name if role == "ref" else name + suffix
            lines.append(f"  {model} u_{prefix}_{role} ({', '.join(pins_in + pins_out)});")

        compare = [
            f"for (value = 0; value < {len(outputs)}; value = value + 1)",
            f"  if ({prefix}_ref[value] !== 1'bx && {prefix}_ref[value] !== 1'bz) begin",
            "    compared = compared + 1;",
            f"    if ({prefix}_ref[value] !== {prefix}_flat[value]) failed = failed + 1;",
            "  end",
        ]
        body.append("    compared = 0;")
        body.append("    failed = 0;")
        clock = [bit for bit, pin in enumerate(inputs) if pin == "CLK"]
        if not clock:
            body.append(f"    for (step = 0; step < {1 << len(inputs)}; step = step + 1) begin")
            body.append(f"      {prefix}_in = step;")
            body.append("      #1;")
            body.extend("      " + line for line in compare)
            body.append("    end")
        else:
            clk = clock[0]
            resets = [bit for bit, pin in enumerate(inputs) if pin in ASYNC_PINS]
            body.append(f"    {prefix}_in = 0;")
            body.append(f"    for (step = 0; step < {CHECK_STEPS}; step = step + 1) begin")
            body.append("      value = $random;")
            body.append(f"      {prefix}_in = ({prefix}_in & {1 << clk}) | (value & ~{1 << clk});")
            for bit in resets:
                body.append(f"      {prefix}_in[{bit}] = ($random % 8) != 0;")
            if len(resets) == 2:
                body.append(f"      if (!{prefix}_in[{resets[0]}]) {prefix}_in[{resets[1]}] = 1'b1;")
            body.append("      #1;")
            body.extend("      " + line for line in compare)
            body.append(f"      {prefix}_in[{clk}] = ~{prefix}_in[{clk}];")
            body.append("      #1;")
            body.extend("      " + line for line in compare)
            body.append("    end")
        body.append("    total = total + 1;")
        body.append("    if (failed != 0 || compared == 0) begin")
        body.append(f'      $display("FAIL cell {name}: %0d of %0d compared outputs differ", failed, compared);')
        body.append("      bad = bad + 1;")
        body.append("    end")
    body.append('    if (bad == 0) $display("PASS gls cells: %0d cell functions match the platform models", total);')
    body.append('    else $display("FAIL gls cells: %0d of %0d cells differ", bad, total);')
    body.append("    $finish;")
    body.append("  end")
    return "\n".join(lines + [""] + body + ["", "endmodule"])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--suffix", default="")
    parser.add_argument("--check", action="store_true", help="write the comparison testbench")
    parser.add_argument("models", nargs="+")
    args = parser.parse_args()

    cells = read_cells(args.models)
    if args.check:
        print(check_bench(cells, args.suffix))
    else:
        print(cell_modules(cells, args.suffix))
    print(f"gls_cells: {len(cells)} cells", file=sys.stderr)


if __name__ == "__main__":
    main()
