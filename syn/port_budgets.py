#!/usr/bin/env python3
# =============================================================================
# port_budgets.py : cut-boundary port budgets of one unit
# =============================================================================

import argparse
import collections
import fnmatch
import os
import re
import sys

# A path that crosses a cut is split where it crosses, in the ratio of its
# delay on either side in the unit netlist. The launching block keeps that
# share of the period and the capturing block the rest, so the two budgets of
# a port pair add up to one period. The worst path through a net sets the
# split: its arrival at the loads of the other blocks, and the period less
# the worst slack among those loads.

OUTSIDE = "(outside)"


# -----------------------------------------------------------------------------
# Elaborated RTLIL before the cut
# -----------------------------------------------------------------------------
class Wire:
    def __init__(self, width, offset, upto, direction):
        self.width = width
        self.offset = offset
        self.upto = upto
        self.direction = direction

    def bit_name(self, name, index):
        if self.width == 1 and self.offset == 0:
            return name
        position = self.offset + (self.width - 1 - index if self.upto else index)
        return f"{name}[{position}]"

    def index_of(self, position):
        index = position - self.offset
        return self.width - 1 - index if self.upto else index


class Module:
    def __init__(self):
        self.wires = {}
        self.cells = {}
        self.connects = []
        self.classes = None

    def bits(self, text):
        """Bits of a signal, least significant first, as (wire, index) or None."""
        tokens = text.replace("{", " { ").replace("}", " } ").split()
        result, _ = self._parse(tokens, 0)
        return result

    def _parse(self, tokens, at):
        token = tokens[at]
        if token == "{":
            parts = []
            at += 1
            while tokens[at] != "}":
                part, at = self._parse(tokens, at)
                parts.append(part)
            bits = []
            for part in reversed(parts):
                bits.extend(part)
            return bits, at + 1
        if re.match(r"^\d+'", token):
            return [None] * int(token.split("'")[0]), at + 1
        if re.match(r"^-?\d+$", token):
            return [None] * 32, at + 1
        wire = self.wires[token]
        indexes = list(range(wire.width))
        at += 1
        if at < len(tokens) and tokens[at].startswith("["):
            select = tokens[at].strip("[]").split(":")
            high = wire.index_of(int(select[0]))
            low = wire.index_of(int(select[-1]))
            indexes = list(range(min(low, high), max(low, high) + 1))
            at += 1
        return [(token, index) for index in indexes], at

    def same_class(self, bit):
        """Every bit joined to this one by a plain connection."""
        if self.classes is None:
            parent = {}

            def find(item):
                while parent.get(item, item) != item:
                    item = parent[item]
                return item

            for left, right in self.connects:
                for a, b in zip(self.bits(left), self.bits(right)):
                    if a is not None and b is not None:
                        parent.setdefault(a, a)
                        parent.setdefault(b, b)
                        parent[find(a)] = find(b)
            self.classes = collections.defaultdict(list)
            for item in list(parent):
                self.classes[find(item)].append(item)
            self.roots = {item: find(item) for item in parent}
        root = self.roots.get(bit)
        return self.classes[root] if root is not None else [bit]


def read_rtlil(path):
    modules = {}
    module = cell = None
    depth = 0
    with open(path) as stream:
        for line in stream:
            words = line.split()
            if not words:
                continue
            keyword = words[0]
            if keyword == "module":
                module = modules.setdefault(words[1], Module())
                depth = 1
            elif keyword in ("process", "switch"):
                depth += 1
            elif keyword == "cell" and depth == 1:
                cell = {"type": words[1], "pins": {}}
                module.cells[words[2]] = cell
                depth += 1
            elif keyword == "end":
                depth -= 1
                cell = None if depth <= 1 else cell
            elif keyword == "wire" and depth == 1:
                width, offset, upto, direction = 1, 0, False, None
                at = 1
                while at < len(words) - 1:
                    if words[at] in ("width", "offset"):
                        value = int(words[at + 1])
                        width, offset = (value, offset) if words[at] == "width" else (width, value)
                        at += 2
                    elif words[at] in ("input", "output", "inout"):
                        direction = words[at]
                        at += 2
                    else:
                        upto = upto or words[at] == "upto"
                        at += 1
                module.wires[words[-1]] = Wire(width, offset, upto, direction)
            elif keyword == "connect" and cell is not None and depth == 2:
                cell["pins"][words[1]] = line.split(None, 2)[2].strip()
            elif keyword == "connect" and depth == 1:
                text = line.split(None, 1)[1]
                left, right = split_pair(text)
                module.connects.append((left, right))
    return modules


def split_pair(text):
    """Two signals of a module-level connect."""
    tokens = text.replace("{", " { ").replace("}", " } ").split()
    level = 0
    for at, token in enumerate(tokens):
        level += token == "{"
        level -= token == "}"
        following = tokens[at + 1] if at + 1 < len(tokens) else ""
        if level == 0 and not following.startswith("["):
            return " ".join(tokens[: at + 1]), " ".join(tokens[at + 1 :])
    raise ValueError(f"cannot split connect {text}")


# -----------------------------------------------------------------------------
# Partition of the unit
# -----------------------------------------------------------------------------
def read_blocks(path):
    blocks = {}
    with open(path) as stream:
        for line in stream:
            words = line.split()
            if len(words) >= 5 and not words[0].startswith("#"):
                cuts = [] if words[4] == "-" else words[4].split(",")
                blocks[words[0]] = (words[1], cuts)
    return blocks


def module_base(cell_type):
    return cell_type.lstrip("\\").split("$")[0]


def partition(modules, blocks, unit):
    """Roots of the blocks and of the cut wrappers, by instance path."""
    tops = [name for name, (module, _) in blocks.items() if module == unit]
    if len(tops) != 1:
        sys.exit(f"port_budgets: no single block of module {unit}")
    roots = {(): tops[0]}
    cut_of = {}

    # Two blocks of one module, such as the halves of the divider, are told
    # apart by the instance name that ends the block name (u_div_hi).
    def block_for(cell_name, cell):
        base = module_base(cell["type"])
        found = [name for name, (module, _) in blocks.items() if module == base]
        if len(found) > 1:
            suffix = "_" + re.sub(r"^u_", "", cell_name.lstrip("\\"))
            found = [name for name in found if name.endswith(suffix)]
        return found[0] if len(found) == 1 else None

    def place(path, block):
        module = modules[cell_type_at(modules, unit, path)]
        for pattern in blocks[block][1]:
            kind, _, glob = pattern.partition(":")
            matches = [name for name, cell in module.cells.items()
                       if fnmatch.fnmatchcase((name if kind == "c" else cell["type"]).lstrip("\\"), glob)]
            if not matches:
                sys.exit(f"port_budgets: no cell {pattern} in {block}")
            for name in matches:
                cut_of[path + (name,)] = block
                enter(path + (name,), module.cells[name])

    def enter(path, cell):
        block = block_for(path[-1], cell)
        roots[path] = block
        if block is not None:
            place(path, block)
            return
        for name, child in modules[cell["type"]].cells.items():
            if child["type"] in modules:
                enter(path + (name,), child)

    place((), tops[0])
    return roots, cut_of


def cell_type_at(modules, unit, path):
    name = "\\" + unit
    for cell in path:
        name = modules[name].cells[cell]["type"]
    return name


# -----------------------------------------------------------------------------
# Timing dump of the unit netlist
# -----------------------------------------------------------------------------
def read_dump(path):
    period = None
    pins = []
    loads = collections.defaultdict(list)
    with open(path) as stream:
        for line in stream:
            words = line.split()
            if not words:
                continue
            if words[0] == "C":
                period = float(words[1])
            elif words[0] == "H" and len(words) == 5:
                pins.append(words[1:])
            elif words[0] == "L" and len(words) == 5:
                loads[words[1]].append((words[2], float(words[3]), float(words[4])))
    if period is None:
        sys.exit(f"port_budgets: no clock period in {path}")
    return period, pins, loads


def resolve(modules, unit, text, cache):
    """RTLIL cell path of the longest part of a netlist instance name, and
    whether the whole name was found."""
    text = text.replace("/", ".")
    if text in cache:
        return cache[text]
    module = modules["\\" + unit]
    path = ()
    rest = text
    while rest and module is not None:
        ends = [len(rest)] + [at for at, char in enumerate(rest) if char == "."][::-1]
        found = next((end for end in ends if "\\" + rest[:end] in module.cells), None)
        if found is None:
            break
        name = "\\" + rest[:found]
        path += (name,)
        module = modules.get(module.cells[name]["type"])
        rest = rest[found + 1 :]
    cache[text] = (path, not rest)
    return cache[text]


def owner(roots, modules, unit, leaf, cache):
    """Block of a leaf pin, None for a cut wrapper's own logic, or OUTSIDE for
    a port of the unit."""
    if "/" not in leaf:
        return OUTSIDE
    path, _ = resolve(modules, unit, leaf.rsplit("/", 1)[0], cache)
    for length in range(len(path), 0, -1):
        if path[:length] in roots:
            return roots[path[:length]]
    return roots[()]


# -----------------------------------------------------------------------------
# Budgets
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("rtlil")
    parser.add_argument("dump")
    parser.add_argument("blocks")
    parser.add_argument("commit")
    parser.add_argument("output")
    args = parser.parse_args()

    modules = read_rtlil(args.rtlil)
    blocks = read_blocks(args.blocks)
    roots, cut_of = partition(modules, blocks, args.unit)
    if not cut_of:
        print(f"QM_BUDGET {args.unit} has no cut boundary")
        if os.path.exists(args.output):
            os.remove(args.output)
        return 0
    period, pins, loads = read_dump(args.dump)
    period = round(period)
    if not pins:
        sys.exit(f"port_budgets: no hierarchical pin in the netlist of {args.unit}")
    cache = {}

    def module_at(path):
        return modules[cell_type_at(modules, args.unit, path)]

    def connection(path, pin):
        return module_at(path[:-1]).bits(module_at(path[:-1]).cells[path[-1]]["pins"][pin])

    # A block root or cut cell that synthesis flattened has no pins in the
    # netlist, so its ports are traced to those of the modules kept inside.
    kept = {resolve(modules, args.unit, instance, cache)[0] for instance, _, _, _ in pins}
    for path in sorted(set(path for path, block in roots.items() if block) | set(cut_of)):
        if path and path not in kept:
            name = ".".join(cell.lstrip("\\") for cell in path)
            print(f"port_budgets: {name} is flattened in the netlist", file=sys.stderr)

    # Wires that a cut cell drives become inputs of the block, the others that
    # it reads become outputs, as in syn/pnr_cut.tcl.
    driven = collections.defaultdict(set)
    for path, block in cut_of.items():
        for pin, wire in module_at(path).wires.items():
            if wire.direction == "output" and pin in module_at(path[:-1]).cells[path[-1]]["pins"]:
                driven[block].update(bit[0] for bit in connection(path, pin) if bit is not None)

    # A wire between two cut cells that no other cell of the block touches,
    # under its own name or an alias, and that is no output of the block,
    # gets no port (syn/pnr_cut.tcl).
    touched_wires = {}
    for block in set(cut_of.values()):
        root = next(path for path, name in roots.items() if name == block)
        parent = module_at(root)
        inner_bits = {(name, index) for name, wire in parent.wires.items() if wire.direction == "output"
                      for index in range(wire.width)}
        for name, cell in parent.cells.items():
            if root + (name,) in cut_of:
                continue
            for text in cell["pins"].values():
                for bit in parent.bits(text):
                    if bit is not None:
                        inner_bits.update((bit[0], index) for index in range(parent.wires[bit[0]].width))
        alias_bits = set()
        for bit in inner_bits:
            alias_bits.update(parent.same_class(bit))
        touched_wires[block] = {wire for wire, _ in alias_bits}

    # Split point of every net that crosses a block boundary
    split = {}
    touched = {}
    for driver, net_loads in loads.items():
        source = owner(roots, modules, args.unit, driver, cache)
        owners = [owner(roots, modules, args.unit, load, cache) for load, _, _ in net_loads]
        crossing = [(arrival, slack) for block, (_, arrival, slack) in zip(owners, net_loads) if block != source]
        if not crossing:
            continue
        arrival = max(arrival for arrival, _ in crossing)
        length = max(period - slack for _, slack in crossing)
        if arrival > 0 and length > 0:
            split[driver] = round(period * arrival / length)
            touched[driver] = set(owners + [source]) - {OUTSIDE, None}

    rows = {}
    named = set()
    sides = collections.defaultdict(set)
    hidden = collections.defaultdict(set)
    conflicts = []

    # A module laid out once for several instances takes the tighter budget
    # of each port.
    def add(block, wire_name, wire, index, direction, driver):
        named.add((block, driver))
        if direction is None:
            return
        sides[(block, driver)].add(direction)
        name = wire.bit_name(wire_name.lstrip("\\"), index)
        value = split[driver] if direction == "input" else period - split[driver]
        if rows.get((block, name), (direction,))[0] != direction:
            conflicts.append(f"{block} {name}")
            return
        rows[(block, name)] = (direction, max(value, rows.get((block, name), (direction, value))[1]))

    def name_pin(path, pin, index, driver):
        child = module_at(path)
        if pin not in child.wires:
            return
        port = child.wires[pin]
        if roots.get(path):
            add(roots[path], pin, port, index, port.direction, driver)
        bit = connection(path, pin)[index]
        if bit is None:
            return
        parent = module_at(path[:-1])
        wire_name, wire_index = bit
        wire = parent.wires[wire_name]
        if path in cut_of:
            block = cut_of[path]
            if wire_name.startswith("$"):
                # expose makes ports of public wires only, so the cut
                # leaves this one without a port.
                hidden[block].add((wire_name, wire_index))
                named.add((block, driver))
            elif wire_name not in driven[block]:
                if wire.direction is None:
                    add(block, wire_name, wire, wire_index, "output", driver)
                elif len(path) > 1:
                    add(block, wire_name, wire, wire_index, wire.direction, driver)
                else:
                    # A port of the unit keeps its own budget.
                    add(block, wire_name, wire, wire_index, None, driver)
            elif wire.direction == "output":
                add(block, wire_name + "_cut", wire, wire_index, "input", driver)
            elif wire.direction is None and wire_name in touched_wires[block]:
                add(block, wire_name, wire, wire_index, "input", driver)
        if len(path) > 1 and path[:-1] not in kept:
            for other_name, other_index in parent.same_class(bit):
                if parent.wires[other_name].direction is not None:
                    name_pin(path[:-1], other_name, other_index, driver)

    for instance, pin_name, _, driver in pins:
        if driver not in split:
            continue
        path, whole = resolve(modules, args.unit, instance, cache)
        match = re.match(r"^(.*?)(?:\[(\d+)\])?$", pin_name)
        pin = "\\" + match.group(1)
        if not whole or pin not in module_at(path).wires:
            continue
        index = module_at(path).wires[pin].index_of(int(match.group(2))) if match.group(2) else 0
        name_pin(path, pin, index, driver)

    write_table(args, period, rows)
    for conflict in conflicts:
        print(f"port_budgets: {conflict} is both an input and an output", file=sys.stderr)
    # A net that enters and leaves a block without logic gets a zero window
    # there, because both of its ports take the split of the same net.
    through = collections.Counter(block for (block, _), directions in sides.items() if len(directions) > 1)
    for block, count in sorted(through.items()):
        print(f"port_budgets: {block} passes {count} nets from input to output without logic", file=sys.stderr)
    for block, bits in sorted(hidden.items()):
        wires = " ".join(sorted({wire.lstrip("\\") for wire, _ in bits}))
        print(f"port_budgets: {block} has no port for {len(bits)} cut bits of {wires}", file=sys.stderr)
    # The unit logic meets a net from or to a unit port there, with no row.
    missing = collections.Counter(block for driver, blocks in touched.items() for block in blocks
                                  if (block, driver) not in named and (block != roots[()] or len(blocks) > 1))
    counts = collections.Counter((block, direction) for (block, _), (direction, _) in rows.items())
    for block in sorted(set(block for block, _ in counts) | set(missing)):
        print(f"QM_BUDGET {block} inputs {counts[(block, 'input')]} outputs {counts[(block, 'output')]} "
              f"unnamed {missing[block]}")
    return 1 if conflicts else 0


def write_table(args, period, rows):
    """Rows of equal budget on adjacent bits of one port are written as a range."""
    grouped = collections.defaultdict(list)
    for (block, name), (direction, value) in rows.items():
        match = re.match(r"^(.*)\[(\d+)\]$", name)
        base, position = (match.group(1), int(match.group(2))) if match else (name, None)
        grouped[(block, base, direction)].append((position, value))
    lines = []
    for (block, base, direction), bits in sorted(grouped.items()):
        bits.sort(key=lambda item: -1 if item[0] is None else item[0])
        start = 0
        while start < len(bits):
            end = start
            while (end + 1 < len(bits) and bits[end + 1][1] == bits[start][1]
                   and bits[start][0] is not None and bits[end + 1][0] == bits[end][0] + 1):
                end += 1
            low, value = bits[start]
            high = bits[end][0]
            port = base if low is None else f"{base}[{high}:{low}]" if high != low else f"{base}[{low}]"
            lines.append(f"{block:<22} {port:<36} {direction:<6} {value:6d}")
            start = end + 1
    with open(args.output, "w") as stream:
        stream.write(f"""# =============================================================================
# {args.unit}.txt : cut-boundary port budgets of {args.unit}
# =============================================================================
#
# Generated by syn/port_budgets.py (make port-budgets UNIT={args.unit}) from
# the netlist of make synth UNIT={args.unit} on the RTL of {args.commit}, timed
# at WC with a period of {period:.0f} ps. Do not edit.
#
# Columns: block, port bits of the block, direction, and the maximum input or
# output delay in picoseconds. The two ports of one crossing get delays that
# add up to the period.
#
""")
        for line in lines:
            stream.write(line + "\n")


if __name__ == "__main__":
    sys.exit(main())
