#!/usr/bin/env python3
"""RAM models of the synthesized top for the gate-level check.

Usage: gate_models.py RAMS_BB_V OUT_RAMS_V
"""

import re
import sys


def black_boxes(path):
    modules = []
    for match in re.finditer(r"^module\s+(\w+)\s*\((.*?)\);(.*?)^endmodule", open(path).read(), re.S | re.M):
        name, body = match.group(1), match.group(3)
        ports = {}
        for port in re.finditer(r"^\s*(input|output)\s+(?:\[(\d+):0\]\s+)?(\w+);", body, re.M):
            ports[port.group(3)] = (port.group(1), int(port.group(2)) + 1 if port.group(2) else 1)
        modules.append((name, [p.strip() for p in match.group(2).split(",")], ports))
    if not modules:
        raise SystemExit(f"gate_models: no black box in {path}")
    return modules


# A RAM black box becomes a RAM wrapper with its behavioural model. The depth
# comes from the address width, so a wrapper of 40 rows is modelled with 64.
def ram_model(name, order, ports):
    if {"en", "we", "addr", "wdata", "rdata"} <= set(ports):
        wrapper = "otoe_ram_sp"
        address = "addr"
    elif {"wen", "waddr", "ren", "raddr", "wdata", "rdata"} <= set(ports):
        wrapper = "otoe_ram_1r1w"
        address = "waddr"
    else:
        raise SystemExit(f"gate_models: {name} has neither RAM wrapper's ports")
    depth = 1 << ports[address][1]
    width = ports["wdata"][1]
    lines = [f"module {name} ("]
    lines.append(",\n".join(f"    {port}" for port in order))
    lines.append(");")
    for port in order:
        direction, port_width = ports[port]
        bus = f"[{port_width - 1}:0] " if port_width > 1 else ""
        lines.append(f"  {direction} wire {bus}{port};")
    lines.append("")
    lines.append(f"  {wrapper} #(")
    lines.append(f"      .DEPTH({depth}),")
    lines.append(f"      .WIDTH({width})")
    lines.append("  ) u_ram (")
    lines.append(",\n".join(f"      .{port}({port})" for port in order))
    lines.append("  );")
    lines.append("endmodule")
    return "\n".join(lines)


def main():
    rams_bb, out_rams = sys.argv[1:3]
    banner = "// Written by syn/gate/gate_models.py for the gate-level check\n"
    models = [ram_model(*module) for module in black_boxes(rams_bb)]
    with open(out_rams, "w") as handle:
        handle.write(banner + "\n" + "\n\n".join(models) + "\n")


if __name__ == "__main__":
    main()
