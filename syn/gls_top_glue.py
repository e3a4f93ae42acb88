#!/usr/bin/env python3
# =============================================================================
# gls_top_glue.py : glue netlist prepared for the top-level harness
# =============================================================================

import fnmatch
import re
import sys

INSTANCE_PARAMS = re.compile(r"^  (\S+) #\($")
PARAMS_END = re.compile(r"^  \) ")
BIT_WIRE = re.compile(r"^\s*wire \\([A-Za-z_]\w*)\[(\d+)\] ;")
PLAIN_WIRE = re.compile(r"^\s*(?:wire|input|output)\s+(?:\[\d+:\d+\]\s*)?([A-Za-z_]\w*)\s*;")
PROBE = re.compile(r'^public_flat_rd\s+-module\s+"qm_top"\s+-var\s+"([^"]+)"')


def probe_patterns(path):
    patterns = []
    with open(path) as handle:
        for line in handle:
            match = PROBE.match(line.strip())
            if match:
                patterns.append(match.group(1))
    if not patterns:
        sys.exit(f"gls_top_glue: no qm_top probe in {path}")
    return patterns


def main():
    netlist, probes = sys.argv[1], sys.argv[2]
    patterns = probe_patterns(probes)
    with open(netlist) as handle:
        lines = handle.read().split("\n")

    # Black box parameters, which the unit netlists do not take
    out = []
    instance_type = None
    for line in lines:
        match = INSTANCE_PARAMS.match(line)
        if match:
            instance_type = match.group(1)
            continue
        if instance_type is not None:
            if PARAMS_END.match(line):
                out.append("  " + instance_type + " " + line[4:])
                instance_type = None
            continue
        out.append(line)

    # Yosys splits a bus between black boxes into one escaped wire per bit.
    # The harness reads some of them as buses, so those are put together
    # again under their RTL name.
    bits = {}
    plain = set()
    for line in out:
        match = BIT_WIRE.match(line)
        if match:
            bits.setdefault(match.group(1), set()).add(int(match.group(2)))
            continue
        match = PLAIN_WIRE.match(line)
        if match:
            plain.add(match.group(1))

    buses = []
    for name in sorted(bits):
        if name in plain or not any(fnmatch.fnmatchcase(name, p) for p in patterns):
            continue
        indices = bits[name]
        msb = max(indices)
        if indices != set(range(msb + 1)):
            sys.exit(f"gls_top_glue: bus {name} lacks bits {sorted(set(range(msb + 1)) - indices)}")
        members = ", ".join(f"\\{name}[{i}] " for i in range(msb, -1, -1))
        buses.append(f"  wire [{msb}:0] {name};")
        buses.append(f"  assign {name} = {{{members}}};")

    end = max(i for i, line in enumerate(out) if line.startswith("endmodule"))
    out[end:end] = buses
    print("\n".join(out), end="")
    print(f"gls_top_glue: {len(buses) // 2} buses put together", file=sys.stderr)


if __name__ == "__main__":
    main()
