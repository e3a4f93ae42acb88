#!/usr/bin/env python3
# =============================================================================
# gls_tb.py : reset testbench for a synthesized netlist
# =============================================================================

import re
import sys

# Every input but clk and rst_n is held at zero. A control output is any
# one-bit output other than a last flag, or any output named as a handshake,
# interrupt or status signal.
CONTROL = re.compile(
    r"(^|_)(t|aw|ar|w|r|b|p)?(valid|ready|irq|idle|busy|done|req|ack|stop|oom|err|"
    r"error|slverr|full|empty|stall|halt|abort|start|release|grant|barrier)(_|$)"
)
PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s*)?([A-Za-z_]\w*)\s*;")

# One-bit outputs that are payload of a valid, checked only while it is high.
# zs_ra_hiz_narrow is a field of the HiZ range beat, and qm_raster reads it
# only with zs_ra_hiz_valid. Its exact flag has no reset and flushes later.
QUALIFIED = {
    "zs_ra_hiz_narrow": "zs_ra_hiz_valid",
}

RESET_CYCLES = 8
CHECK_CYCLES = 32
HALF_PERIOD_NS = 0.938


def read_ports(netlist, design):
    ports = []
    inside = False
    with open(netlist) as handle:
        for line in handle:
            if re.match(r"^\s*module\s+" + re.escape(design) + r"\s*\(", line):
                inside = True
            elif inside and re.match(r"^\s*endmodule", line):
                break
            elif inside:
                match = PORT.match(line)
                if match:
                    direction, msb, lsb, name = match.groups()
                    width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                    ports.append((direction, name, width))
    return ports


def main():
    netlist, design = sys.argv[1], sys.argv[2]
    ports = read_ports(netlist, design)
    names = {name for _, name, _ in ports}
    if not ports:
        sys.exit(f"gls_tb: module {design} not found in {netlist}")
    if not {"clk", "rst_n"} <= names:
        sys.exit(f"gls_tb: {design} has no clk or rst_n port")

    inputs = [(n, w) for d, n, w in ports if d == "input" and n not in ("clk", "rst_n")]
    outputs = [(n, w) for d, n, w in ports if d == "output"]
    controls = [
        (n, w) for n, w in outputs if CONTROL.search(n) or (w == 1 and not n.endswith("last"))
    ]
    for name, valid in QUALIFIED.items():
        if name in names and valid not in names:
            sys.exit(f"gls_tb: {design} has {name} but not its valid {valid}")
    if not controls:
        sys.exit(f"gls_tb: {design} has no control outputs to check")

    lines = ["`timescale 1ns / 1ps", "", "module qm_gls_tb;", ""]
    lines.append("  reg clk = 1'b0;")
    lines.append("  reg rst_n = 1'b0;")
    for name, width in inputs:
        lines.append(f"  reg [{width - 1}:0] {name} = {width}'d0;")
    for name, width in outputs:
        lines.append(f"  wire [{width - 1}:0] {name};")
    lines.append("  integer cycle;")
    lines.append("  integer unknown = 0;")
    lines.append("")
    connections = ",\n".join(f"      .{n}({n})" for _, n, _ in ports)
    lines.append(f"  {design} u_dut (\n{connections}\n  );")
    lines.append("")
    lines.append(f"  always #{HALF_PERIOD_NS} clk = ~clk;")
    lines.append("")
    lines.append("  initial begin")
    lines.append(f"    repeat ({RESET_CYCLES}) @(posedge clk);")
    lines.append("    @(negedge clk) rst_n = 1'b1;")
    lines.append(f"    for (cycle = 0; cycle < {CHECK_CYCLES}; cycle = cycle + 1) begin")
    lines.append("      @(negedge clk);")
    for name, _ in controls:
        valid = QUALIFIED.get(name)
        if valid:
            lines.append(f"      if ({valid} !== 1'b0 && ^{name} === 1'bx) begin")
        else:
            lines.append(f"      if (^{name} === 1'bx) begin")
        lines.append(f'        $display("X on {name} = %b in cycle %0d", {name}, cycle);')
        lines.append("        unknown = unknown + 1;")
        lines.append("      end")
    lines.append("    end")
    lines.append("    if (unknown == 0)")
    lines.append(
        f'      $display("PASS gls {design}: {len(controls)} control outputs known '
        f'for {CHECK_CYCLES} cycles after reset");'
    )
    lines.append("    else")
    lines.append(f'      $display("FAIL gls {design}: %0d unknown control samples", unknown);')
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    print("\n".join(lines))


if __name__ == "__main__":
    main()
