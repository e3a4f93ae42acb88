#!/usr/bin/env python3
# =============================================================================
# port_budgets.py : cut-boundary port budgets of one unit
# =============================================================================

import argparse
import collections
import fnmatch
import functools
import os
import re
import sys

# The worst path through a crossing net is shared among the blocks it passes
# through. Each block keeps its own delay on the path in the unit netlist and
# gets an equal part of the path's slack, so a block with little logic on the
# path, such as a capture into a macro or a net passing straight through,
# still gets its part. The two delays of a crossing add up to one period. The
# input or output delay of a unit port is part of the path's arrival or
# required time, so it stays on its own side and is not shared.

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


def dropping_blocks(path):
    """Blocks whose flow settings drop the ports that only cut cells touch."""
    names = set()
    with open(path) as stream:
        for line in stream:
            words = line.split()
            if len(words) >= 6 and not words[0].startswith("#") and "QM_PNR_CUT_PORTS=drop" in words[5].split(","):
                names.add(words[0])
    return names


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
    # apart by the name that ends the block name: that of the instance
    # (u_div_hi) or of its generate loop (gen_edge[0].u_term).
    def block_for(cell_name, cell):
        base = module_base(cell["type"])
        found = [name for name, (module, _) in blocks.items() if module == base]
        if len(found) > 1:
            instance = cell_name.lstrip("\\")
            scopes = [re.sub(r"^(u|gen)_|\[\d+\]$", "", scope) for scope in instance.split(".")]
            found = [name for name in found if any(name.endswith("_" + scope) for scope in scopes)]
            if len(found) != 1:
                sys.exit(f"port_budgets: no single block of {base} for {instance}")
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
# Unnamed wires on cut pins
# -----------------------------------------------------------------------------
def cut_names(module, cut_cells, taken):
    """Public names that syn/pnr_cut.tcl gives the unnamed wires on the pins
    of the cut cells of one block."""
    names = {}
    taken = set(taken)
    for cell in sorted(cut_cells, key=lambda name: name[1:]):
        for pin in sorted(module.cells[cell]["pins"], key=lambda name: name[1:]):
            text = module.cells[cell]["pins"][pin]
            for token in text.replace("{", " { ").replace("}", " } ").split():
                if not token.startswith("$") or token in names:
                    continue
                base = re.sub(r"[^A-Za-z0-9_]", "_", f"{cell[1:]}_{pin[1:]}")
                name = base
                suffix = 2
                while name in taken:
                    name = f"{base}_{suffix}"
                    suffix += 1
                taken.add(name)
                names[token] = "\\" + name
    return names


# -----------------------------------------------------------------------------
# Timing dump of the unit netlist
# -----------------------------------------------------------------------------
class Timing:
    def __init__(self):
        self.period = None
        self.pins = []
        self.names = {}
        self.arrival = {}
        self.slack = {}
        self.fanin = collections.defaultdict(list)
        self.fanout = collections.defaultdict(list)

    def required(self, vertex):
        return self.arrival[vertex] + self.slack[vertex]

    def predecessor(self, vertex):
        """Previous pin on the latest path to a pin, or None at a start point.
        The input of a cell with the worst slack is its latest, because its
        slack is the output's required time less its arrival and arc delay."""
        edges = self.fanin.get(vertex, ())
        if not edges or any(kind == "s" for _, kind in edges):
            return None
        for source, kind in edges:
            if kind == "w":
                return source
        return min(edges, key=lambda edge: (self.slack[edge[0]], -self.arrival[edge[0]]))[0]

    def successor(self, vertex):
        """Next pin on the path of the earliest required time, or None at an
        end point."""
        edges = [edge for edge in self.fanout.get(vertex, ()) if edge[1] != "s"]
        if not edges:
            return None
        return min(edges, key=lambda edge: (self.required(edge[0]), edge[0]))[0]


def read_dump(path):
    timing = Timing()
    with open(path) as stream:
        for line in stream:
            words = line.split()
            if not words:
                continue
            if words[0] == "V" and len(words) == 5:
                vertex = int(words[1])
                timing.names[vertex] = words[2]
                timing.arrival[vertex] = float(words[3])
                timing.slack[vertex] = float(words[4])
            elif words[0] == "E" and len(words) == 4:
                source, sink = int(words[1]), int(words[2])
                timing.fanout[source].append((sink, words[3]))
                timing.fanin[sink].append((source, words[3]))
            elif words[0] == "H" and len(words) == 5:
                timing.pins.append(words[1:])
            elif words[0] == "C":
                timing.period = float(words[1])
    if timing.period is None:
        sys.exit(f"port_budgets: no clock period in {path}")
    return timing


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


# -----------------------------------------------------------------------------
# Worst paths through the crossings
# -----------------------------------------------------------------------------
# A pin is placed at a level of the RTLIL hierarchy, its cell path, and a port
# of the unit at PORT. A wire from one pin to another climbs to their common
# level and descends again, and every level on the way belongs to a block, to
# the logic of a cut wrapper (None) or, for PORT, to the outside. A block that
# the wire only passes is on the path where the cut gives it an input and an
# output on that net, and otherwise the net runs past it at the level above.
PORT = "(port)"


class Paths:
    def __init__(self, timing, level_of, owner_of, passes):
        self.timing = timing
        self.level_of = level_of
        self.owner_of = owner_of
        self.passes = passes
        self.before = {}
        self.after = {}

    @staticmethod
    def route(start, end):
        head = [PORT] if start == PORT else []
        tail = [PORT] if end == PORT else []
        start = () if start == PORT else start
        end = () if end == PORT else end
        common = 0
        while common < min(len(start), len(end)) and start[common] == end[common]:
            common += 1
        up = [start[:length] for length in range(len(start), common - 1, -1)]
        down = [end[:length] for length in range(common + 1, len(end) + 1)]
        return head + up + down + tail

    def owners(self, levels, driver):
        """Owners of the levels of a wire, without the blocks it runs past."""
        owners = [self.owner_of(level) for level in levels]
        ends = (owners[0], owners[-1])
        return [owner if owner in ends or owner is None or self.passes(owner, driver) else None
                for owner in owners]

    # Owners from the start point of the latest path to a pin, and from a pin
    # along the earliest required times to an end point, each in order and
    # without repeats. Both are kept per pin, because paths share their ends.
    def _chain(self, vertex, memo, step, forward):
        chain = []
        seen = set()
        while vertex not in memo:
            following = step(vertex)
            if following in seen:
                following = None
            chain.append((vertex, following))
            seen.add(vertex)
            if following is None:
                break
            vertex = following
        for vertex, following in reversed(chain):
            here = self.level_of(vertex)
            if following is None:
                sequence = [self.owner_of(here)]
            elif forward:
                sequence = self.owners(self.route(here, self.level_of(following)), vertex) + list(memo[following])
            else:
                sequence = list(memo[following]) + self.owners(self.route(self.level_of(following), here), following)
            memo[vertex] = tuple(compress(sequence))
        return memo[chain[0][0]] if chain else memo[vertex]

    def owners_before(self, vertex):
        return self._chain(vertex, self.before, self.timing.predecessor, False)

    def owners_after(self, vertex):
        return self._chain(vertex, self.after, self.timing.successor, True)


def compress(owners):
    result = []
    for owner in owners:
        if not result or result[-1] != owner:
            result.append(owner)
    return result


def count_blocks(owners):
    return sum(1 for owner in owners if owner is not None and owner != OUTSIDE)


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
    dropping = dropping_blocks(args.blocks)
    roots, cut_of = partition(modules, blocks, args.unit)
    if not cut_of:
        print(f"QM_BUDGET {args.unit} has no cut boundary")
        if os.path.exists(args.output):
            os.remove(args.output)
        return 0
    timing = read_dump(args.dump)
    period = round(timing.period)
    if not timing.pins:
        sys.exit(f"port_budgets: no hierarchical pin in the netlist of {args.unit}")
    cache = {}

    def module_at(path):
        return modules[cell_type_at(modules, args.unit, path)]

    def connection(path, pin):
        return module_at(path[:-1]).bits(module_at(path[:-1]).cells[path[-1]]["pins"][pin])

    # A block root or cut cell that synthesis flattened has no pins in the
    # netlist, so its ports are traced to those of the modules kept inside.
    kept = {resolve(modules, args.unit, instance, cache)[0] for instance, _, _, _ in timing.pins}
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
    # gets no port (syn/pnr_cut.tcl). With QM_PNR_CUT_PORTS=drop neither
    # does a port of the block's module that only cut cells touch.
    touched_wires = {}
    dropped = collections.defaultdict(set)
    renamed = {}
    for block in set(cut_of.values()):
        root = next(path for path, name in roots.items() if name == block)
        parent = module_at(root)
        inner_bits = set() if block in dropping else \
            {(name, index) for name, wire in parent.wires.items() if wire.direction == "output"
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
        if block in dropping:
            dropped[block] = {name for name, wire in parent.wires.items()
                              if wire.direction is not None and name not in touched_wires[block]}
        cut_cells = [path[-1] for path in cut_of if path[:-1] == root]
        public = {name[1:] for name in parent.wires if name.startswith("\\")}
        renamed[block] = cut_names(parent, cut_cells, public)

    # Ports of the blocks on every crossing net, and the sides on which each
    # block meets the net
    def under(level, path):
        return level != PORT and level[: len(path)] == path

    def level_of(vertex):
        name = timing.names[vertex]
        if "/" not in name:
            return PORT
        return resolve(modules, args.unit, name.rsplit("/", 1)[0], cache)[0]

    owner_cache = {}

    def owner_of(level):
        if level == PORT:
            return OUTSIDE
        if level not in owner_cache:
            owner_cache[level] = next((roots[level[:length]] for length in range(len(level), 0, -1)
                                       if level[:length] in roots), roots[()])
        return owner_cache[level]

    level_of = functools.lru_cache(maxsize=None)(level_of)
    vertex_of = {name: vertex for vertex, name in timing.names.items()}

    # Clock pins, which launch from the clock, are no loads of a crossing.
    def clock_pin(vertex):
        return any(kind == "s" for _, kind in timing.fanout.get(vertex, ()))

    crossing = {}
    touched = {}
    for driver, driver_vertex in vertex_of.items():
        loads = [sink for sink, kind in timing.fanout.get(driver_vertex, ()) if kind == "w" and not clock_pin(sink)]
        if not loads:
            continue
        source = owner_of(level_of(driver_vertex))
        owners = [owner_of(level_of(load)) for load in loads]
        if any(block != source for block in owners):
            crossing[driver] = loads
            touched[driver] = set(owners + [source]) - {OUTSIDE, None}

    ports = []
    named = set()
    sides = collections.defaultdict(set)
    hidden = collections.defaultdict(set)

    def add(block, wire_name, wire, index, direction, driver, path, side=None):
        named.add((block, driver))
        sides[(block, driver)].add(direction or side)
        if direction is not None:
            ports.append((block, wire.bit_name(wire_name.lstrip("\\"), index), direction, driver, path))

    def name_pin(path, pin, index, driver):
        child = module_at(path)
        if pin not in child.wires:
            return
        port = child.wires[pin]
        if roots.get(path) and pin not in dropped[roots[path]]:
            add(roots[path], pin, port, index, port.direction, driver, path)
        bit = connection(path, pin)[index]
        if bit is None:
            return
        parent = module_at(path[:-1])
        wire_name, wire_index = bit
        wire = parent.wires[wire_name]
        if path in cut_of:
            block = cut_of[path]
            port_name = renamed[block].get(wire_name, wire_name)
            if port_name.startswith("$"):
                hidden[block].add((wire_name, wire_index))
                named.add((block, driver))
            elif wire_name in dropped[block]:
                named.add((block, driver))
            elif wire_name not in driven[block]:
                if wire.direction is None:
                    add(block, port_name, wire, wire_index, "output", driver, path)
                elif len(path) > 1:
                    add(block, port_name, wire, wire_index, wire.direction, driver, path)
                else:
                    # A port of the unit keeps its own budget.
                    add(block, port_name, wire, wire_index, None, driver, path, wire.direction)
            elif wire.direction == "output":
                add(block, port_name + "_cut", wire, wire_index, "input", driver, path)
            elif wire.direction is None and wire_name in touched_wires[block]:
                add(block, port_name, wire, wire_index, "input", driver, path)
        if len(path) > 1 and path[:-1] not in kept:
            for other_name, other_index in parent.same_class(bit):
                if parent.wires[other_name].direction is not None:
                    name_pin(path[:-1], other_name, other_index, driver)

    for instance, pin_name, _, driver in timing.pins:
        if driver not in crossing:
            continue
        path, whole = resolve(modules, args.unit, instance, cache)
        match = re.match(r"^(.*?)(?:\[(\d+)\])?$", pin_name)
        pin = "\\" + match.group(1)
        if not whole or pin not in module_at(path).wires:
            continue
        index = module_at(path).wires[pin].index_of(int(match.group(2))) if match.group(2) else 0
        name_pin(path, pin, index, driver)

    # The unit logic meets a net of a unit port through that port, unless
    # the port is dropped.
    def unit_port(name):
        return "\\" + re.sub(r"\[\d+\]$", "", name) not in dropped[roots[()]]

    for driver, loads in crossing.items():
        if level_of(vertex_of[driver]) == PORT and unit_port(driver):
            sides[(roots[()], driver)].add("input")
        if any(level_of(load) == PORT and unit_port(timing.names[load]) for load in loads):
            sides[(roots[()], driver)].add("output")

    def passes(block, driver_vertex):
        return len(sides.get((block, timing.names[driver_vertex]), ())) > 1

    paths = Paths(timing, level_of, owner_of, passes)

    # The crossing of a net at the boundary of the instance at path. Its worst
    # path runs through the load beyond the boundary with the worst slack.
    # With m blocks ahead of the boundary and n on the whole path, the point
    # lies at the arrival there plus m / n of the path's slack.
    @functools.lru_cache(maxsize=None)
    def split_point(driver, path):
        driver_vertex = vertex_of[driver]
        inward = not under(level_of(driver_vertex), path)
        beyond = [load for load in crossing[driver] if under(level_of(load), path) == inward]
        if not beyond:
            return None
        load = min(beyond, key=lambda vertex: (timing.slack[vertex], vertex))
        levels = paths.route(level_of(driver_vertex), level_of(load))
        if path not in levels:
            return None
        at = levels.index(path) + (0 if inward else 1)
        owners = paths.owners(levels, driver_vertex)
        ahead = compress(list(paths.owners_before(driver_vertex)) + owners[:at])
        behind = compress(owners[at:] + list(paths.owners_after(load)))
        blocks = count_blocks(ahead) + count_blocks(behind)
        if ahead[-1] == behind[0] and count_blocks(ahead[-1:]):
            blocks -= 1
        if blocks == 0:
            return None
        slack = timing.slack[load]
        return round(timing.arrival[driver_vertex] + count_blocks(ahead) * slack / blocks)

    # A module laid out once for several instances takes the tighter budget
    # of each port.
    # A port with no timed load beyond it keeps the delay of section 2.1.
    rows = {}
    untimed = collections.defaultdict(set)
    conflicts = []
    for block, name, direction, driver, path in ports:
        point = split_point(driver, path)
        if point is None:
            untimed[block].add(name)
            continue
        value = point if direction == "input" else period - point
        if rows.get((block, name), (direction,))[0] != direction:
            conflicts.append(f"{block} {name}")
            continue
        rows[(block, name)] = (direction, max(value, rows.get((block, name), (direction, value))[1]))

    write_table(args, period, rows)
    for conflict in conflicts:
        print(f"port_budgets: {conflict} is both an input and an output", file=sys.stderr)
    for block, bits in sorted(hidden.items()):
        wires = " ".join(sorted({wire.lstrip("\\") for wire, _ in bits}))
        print(f"port_budgets: {block} has no port for {len(bits)} cut bits of {wires}", file=sys.stderr)
    # The unit logic meets a net from or to a unit port there, with no row.
    missing = collections.Counter(block for driver, owners in touched.items() for block in owners
                                  if (block, driver) not in named and (block != roots[()] or len(owners) > 1))
    counts = collections.Counter((block, direction) for (block, _), (direction, _) in rows.items())
    for block in sorted(set(block for block, _ in counts) | set(missing) | set(untimed)):
        print(f"QM_BUDGET {block} inputs {counts[(block, 'input')]} outputs {counts[(block, 'output')]} "
              f"unnamed {missing[block]} untimed {len(untimed[block] - {name for other, name in rows if other == block})}")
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
