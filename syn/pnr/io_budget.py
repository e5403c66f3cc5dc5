#!/usr/bin/env python3
"""Write the layout SDC of every unit from the boundary figures of the synthesis runs.

Usage: io_budget.py TOP_V SYNTH_DIR OUT_SDC UNIT...
"""

import math
import re
import sys

PERIOD_PS = 2560

# The engine's own ports are registered outside it. They get a fifth of the
# period outside for setup, the margin the synthesis probe keeps, and none for
# hold.
TOP_SETUP_PS = 512
TOP_HOLD_PS = 0

# Clock insertion delay of otoe_regs after CTS (make pnr), earliest and
# latest register at the slow (WC) and fast (BC) corners
CLOCK_WC_EARLY_PS = 214
CLOCK_WC_LATE_PS = 260
CLOCK_BC_EARLY_PS = 139
CLOCK_BC_LATE_PS = 176

KEYWORDS = {"input", "output", "wire", "reg", "signed"}


def read_figures(path):
    figures = {}
    complete = False
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if words == ["end"]:
                complete = True
                break
            if len(words) != 4 or words[0] not in ("input", "output"):
                raise SystemExit(f"io_budget: cannot parse '{line.strip()}' in {path}")
            direction, name, setup, hold = words
            figures[name] = (
                direction,
                None if setup == "-" else float(setup),
                None if hold == "-" else float(hold),
            )
    if not complete:
        raise SystemExit(f"io_budget: {path} has no end line")
    return figures


def identifiers(expression):
    expression = re.sub(r"\d*'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ]+", " ", expression)
    expression = re.sub(r"\[[^\]]*\]", " ", expression)
    return [word for word in re.findall(r"[A-Za-z_]\w*", expression) if word not in KEYWORDS]


def read_top(path, units):
    text = open(path).read()
    header = text[: text.index(");")]
    top_ports = {}
    for match in re.finditer(r"\b(input|output)\s+wire\s*(?:\[[^\]]*\])?\s*(\w+)", header):
        top_ports[match.group(2)] = match.group(1)

    # Instance connections, one port a line
    connections = {}
    pattern = re.compile(r"^\s*(otoe_\w+)\s*(?:#\s*\((.*?)^\s*\))?\s*(u_\w+)\s*\((.*?)^\s*\);",
                         re.S | re.M)
    for match in pattern.finditer(text):
        module = match.group(1)
        if module not in units:
            continue
        ports = {}
        for port in re.finditer(r"\.(\w+)\s*\(([^()]*(?:\([^()]*\)[^()]*)*)\)", match.group(4)):
            ports[port.group(1)] = identifiers(port.group(2))
        connections[module] = ports
    missing = [unit for unit in units if unit not in connections]
    if missing:
        raise SystemExit(f"io_budget: no instance of {' '.join(missing)} in {path}")
    return top_ports, connections


def main():
    top_v, synth_dir, out_sdc = sys.argv[1:4]
    units = sys.argv[4:]
    figures = {unit: read_figures(f"{synth_dir}/{unit}/io_figures.txt") for unit in units}
    top_ports, connections = read_top(top_v, units)

    # Drivers and loads of every net of the top
    drivers = {}
    loads = {}
    for name, direction in top_ports.items():
        if direction == "input":
            drivers.setdefault(name, []).append(("top", name))
        else:
            loads.setdefault(name, []).append(("top", name))
    for unit, ports in connections.items():
        for port, nets in ports.items():
            if port not in figures[unit]:
                continue
            direction = figures[unit][port][0]
            for net in nets:
                table = drivers if direction == "output" else loads
                table.setdefault(net, []).append((unit, port))

    lines = [
        "# Layout constraints of the units, written by syn/pnr/io_budget.py from the",
        "# boundary figures of make synth-units (syn/pnr/io_figures.tcl), do not edit",
        "",
        "# Engine clock, 390.625 MHz",
        f"set clk_period {PERIOD_PS}",
        "create_clock -name clk -period $clk_period [get_ports clk]",
        "",
        "# Registers of the neighbouring units",
        "# They hang on the same clock tree as ours, so the ports are timed against",
        "# virtual clocks whose source latency is the insertion delay of that tree,",
        f"# measured on otoe_regs: {CLOCK_WC_EARLY_PS} to {CLOCK_WC_LATE_PS} ps at WC and "
        f"{CLOCK_BC_EARLY_PS} to {CLOCK_BC_LATE_PS} ps at BC.",
        "# SDC has one latency a check for both corners, so each takes the corner",
        "# where it binds: a neighbour launches late at WC for setup and early at BC",
        "# for hold, and captures early at WC for setup and late at BC for hold.",
        "# This is pessimistic for input hold at WC, and optimistic by up to 84 ps",
        "# for output setup at BC and output hold at WC, where the slack is wide.",
        "create_clock -name clk_in -period $clk_period",
        f"set_clock_latency -source -max {CLOCK_WC_LATE_PS} [get_clocks clk_in]",
        f"set_clock_latency -source -min {CLOCK_BC_EARLY_PS} [get_clocks clk_in]",
        "create_clock -name clk_out -period $clk_period",
        f"set_clock_latency -source -min {CLOCK_WC_EARLY_PS} [get_clocks clk_out]",
        f"set_clock_latency -source -max {CLOCK_BC_LATE_PS} [get_clocks clk_out]",
        "",
        "# Boundary of each unit",
        "# An input is given the latest (-max, slow corner) and earliest (-min, fast",
        "# corner) arrival that its driving unit showed at that output in its own",
        "# synthesis. An output is given the port-to-register time of the units it",
        "# feeds, with their setup (-max), and their shortest port-to-register path",
        "# less their hold time (-min). Ports of the engine itself get",
        f"# {TOP_SETUP_PS} ps for setup and {TOP_HOLD_PS} ps for hold outside. A port",
        "# that is unused or constant on the other side gets 0 ps.",
        "switch -- [current_design] {",
    ]

    for unit in units:
        groups = {}
        for port in sorted(figures[unit]):
            direction, _, _ = figures[unit][port]
            if port in ("clk",):
                continue
            nets = connections[unit].get(port, [])
            setup_values = []
            hold_values = []
            sources = set()
            peers = drivers if direction == "input" else loads
            for net in nets:
                for peer, peer_port in peers.get(net, []):
                    if peer == unit:
                        continue
                    if peer == "top":
                        setup_values.append(TOP_SETUP_PS)
                        hold_values.append(TOP_HOLD_PS)
                        sources.add("engine ports")
                        continue
                    _, peer_setup, peer_hold = figures[peer][peer_port]
                    if peer_setup is not None:
                        setup_values.append(peer_setup)
                        sources.add(peer)
                    if peer_hold is not None:
                        hold_values.append(peer_hold)
                        sources.add(peer)
            setup = math.ceil(max(setup_values) / 10) * 10 if setup_values else 0
            hold = math.floor(min(hold_values) / 10) * 10 if hold_values else 0
            source = ", ".join(sorted(sources)) if sources else "unused or constant"
            groups.setdefault((direction, source, setup, hold), []).append(port)

        lines.append(f"  {unit} {{")
        for (direction, source, setup, hold), ports in sorted(groups.items()):
            command = "set_input_delay" if direction == "input" else "set_output_delay"
            selection = "[get_ports {" + " ".join(ports) + "}]"
            lines.append(f"    # {direction}s, {'from' if direction == 'input' else 'to'} {source}")
            clock = "clk_in" if direction == "input" else "clk_out"
            lines.append(f"    {command} -max {setup} -clock {clock} {selection}")
            lines.append(f"    {command} -min {hold} -clock {clock} {selection}")
        lines.append("  }")

    lines.append("  default {")
    lines.append('    error "no boundary figures for [current_design]"')
    lines.append("  }")
    lines.append("}")

    with open(out_sdc, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
