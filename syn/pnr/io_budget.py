#!/usr/bin/env python3
"""Write the layout SDC of every unit from the boundary figures of the synthesis runs.

Usage: io_budget.py TOP_V SYNTH_DIR OUT_SDC UNIT...
       io_budget.py --check TOP_V SDC UNIT...
"""

import math
import re
import subprocess
import sys

PERIOD_PS = 2560

# The engine's own ports, from the interface budget: inputs are valid 512 ps
# after the edge and outputs are due 512 ps before the next one, nothing for
# hold. These are given as they stand, without the rounding of the measured
# figures.
TOP_SETUP_PS = 512
TOP_HOLD_PS = 0

# Clock insertion delay of otoe_regs after CTS (make pnr), earliest and
# latest register at the slow (WC) and fast (BC) corners
CLOCK_WC_EARLY_PS = 214
CLOCK_WC_LATE_PS = 260
CLOCK_BC_EARLY_PS = 139
CLOCK_BC_LATE_PS = 176

KEYWORDS = {"input", "output", "wire", "reg", "signed"}
PORT_PATTERN = re.compile(
    r"\b(input|output)\s+(?:wire\s+|reg\s+)?(?:signed\s+)?(?:\[[^\]]*\]\s*)?(\w+)")


def fail(message):
    raise SystemExit(f"io_budget: {message}")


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
                fail(f"cannot parse '{line.strip()}' in {path}")
            direction, name, setup, hold = words
            figures[name] = (
                direction,
                None if setup == "-" else float(setup),
                None if hold == "-" else float(hold),
            )
    if not complete:
        fail(f"{path} has no end line")
    return figures


def identifiers(expression):
    expression = re.sub(r"\d*'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ]+", " ", expression)
    expression = re.sub(r"\[[^\]]*\]", " ", expression)
    return [word for word in re.findall(r"[A-Za-z_]\w*", expression) if word not in KEYWORDS]


def module_ports(path):
    """Port names and directions of the first module of a file, ANSI or not."""
    text = re.sub(r"//[^\n]*", "", open(path).read())
    start = re.search(r"\bmodule\s+\w+\s*(?:#\s*\((?:[^()]|\([^()]*\))*\)\s*)?\(", text)
    if not start:
        fail(f"no module header in {path}")
    header = text[start.end(): text.index(");", start.end())]
    if PORT_PATTERN.search(header):
        return {match.group(2): match.group(1) for match in PORT_PATTERN.finditer(header)}
    ports = {}
    for name in re.findall(r"\w+", header):
        declaration = re.search(rf"\b(input|output)\b[^;]*?\b{name}\s*[,;]", text)
        if not declaration:
            fail(f"no direction for port {name} in {path}")
        ports[name] = declaration.group(1)
    return ports


class Top:
    """Nets of the top: who drives them and who reads them, through its glue."""

    def __init__(self, path, units):
        text = re.sub(r"//[^\n]*", "", open(path).read())
        self.ports = module_ports(path)
        self.nets = set(self.ports) | set(re.findall(r"^\s*wire\b[^;]*?(\w+)\s*;", text, re.M))

        # Only instances of the units and continuous assignments can be followed
        if re.search(r"\balways\b", text):
            fail(f"{path} has an always block, whose drivers cannot be followed")
        if re.search(r"^\s*wire\b[^;]*=", text, re.M):
            fail(f"{path} assigns a net in its declaration, which cannot be followed")
        instance = re.compile(r"^\s*(\w+)\s*(?:#\s*\((.*?)^\s*\))?\s*(u_\w+)\s*\((.*?)^\s*\);",
                              re.S | re.M)
        self.connections = {}
        for match in instance.finditer(text):
            module = match.group(1)
            if module not in units:
                fail(f"instance {match.group(3)} of {module} in {path} is not a unit")
            ports = {}
            for port in re.finditer(r"\.(\w+)\s*\(([^()]*(?:\([^()]*\)[^()]*)*)\)", match.group(4)):
                ports[port.group(1)] = port.group(2).strip()
            self.connections[module] = ports
        missing = [unit for unit in units if unit not in self.connections]
        if missing:
            fail(f"no instance of {' '.join(missing)} in {path}")

        # Glue: each assigned net and the nets it is computed from. Upper-case
        # names are constants.
        self.glue = {}
        statements = re.findall(r"\bassign\b([^;]*);", text)
        for statement in statements:
            match = re.fullmatch(r"\s*(\w+)\s*=(.*)", statement, re.S)
            if not match:
                fail(f"cannot follow 'assign{statement};' in {path}")
            sources = [name for name in identifiers(match.group(2)) if not name.isupper()]
            for name in [match.group(1)] + sources:
                if name not in self.nets:
                    fail(f"'{name}' of 'assign{statement};' is not a net of {path}")
            self.glue[match.group(1)] = sources

        # Unit pins on each net
        self.unit_drivers = {}
        self.unit_loads = {}
        for unit, ports in self.connections.items():
            directions = module_ports(f"rtl/{unit}.v")
            for port, expression in ports.items():
                if port not in directions:
                    fail(f"{unit} has no port {port}")
                table = self.unit_drivers if directions[port] == "output" else self.unit_loads
                for net in identifiers(expression):
                    if net.isupper():
                        continue
                    if net not in self.nets:
                        fail(f"{unit}.{port} is connected to '{net}', which is not a net of {path}")
                    table.setdefault(net, []).append((unit, port))

    def drivers(self, net, seen=()):
        """Unit outputs and engine inputs behind a net, and whether glue is on the way."""
        found = [(unit, port) for unit, port in self.unit_drivers.get(net, [])]
        if self.ports.get(net) == "input":
            found.append(("top", net))
        through_glue = False
        if net in self.glue:
            if net in seen:
                fail(f"combinational loop through the glue of the top at {net}")
            through_glue = True
            for source in self.glue[net]:
                found.extend(self.drivers(source, seen + (net,))[0])
        if not found:
            fail(f"net {net} has no driver that the budget can follow")
        if len(self.unit_drivers.get(net, [])) + (net in self.glue) + (self.ports.get(net) == "input") > 1:
            fail(f"net {net} has more than one driver")
        return found, through_glue

    def loads(self, net, seen=()):
        """Unit inputs and engine outputs that a net reaches, and whether through glue."""
        found = list(self.unit_loads.get(net, []))
        if self.ports.get(net) == "output":
            found.append(("top", net))
        through_glue = False
        for target, sources in self.glue.items():
            if net in sources:
                if target in seen:
                    fail(f"combinational loop through the glue of the top at {target}")
                through_glue = True
                found.extend(self.loads(target, seen + (target,))[0])
        if not found:
            fail(f"net {net} has no load that the budget can follow")
        return found, through_glue


def port_budget(top, figures, unit, port, direction):
    """Delays of one unit port and the label of where they come from."""
    expression = top.connections[unit].get(port)
    if expression is None:
        fail(f"{unit}.{port} is not connected in the top")
    nets = [net for net in identifiers(expression) if not net.isupper()]
    if not nets:
        if direction == "output" and expression == "":
            return 0, 0, "open in the top"
        if direction == "input":
            return 0, 0, "constant in the top"
        fail(f"{unit}.{port} is connected to '{expression}', which the budget cannot follow")

    setups = []
    holds = []
    peers = set()
    muxed = False
    for net in nets:
        found, through_glue = top.drivers(net) if direction == "input" else top.loads(net)
        muxed = muxed or through_glue
        for peer, peer_port in found:
            peers.add("engine ports" if peer == "top" else peer)
            if peer == "top":
                setups.append(TOP_SETUP_PS)
                holds.append(TOP_HOLD_PS)
                continue
            if peer_port not in figures[peer]:
                fail(f"no figure for {peer}.{peer_port}")
            _, peer_setup, peer_hold = figures[peer][peer_port]
            if peer_setup is None:
                continue
            setups.append(math.ceil(peer_setup / 10) * 10)
            if peer_hold is not None:
                holds.append(math.floor(peer_hold / 10) * 10)

    label = ", ".join(sorted(peers))
    if muxed:
        label += " through the glue of the top"
    if not setups:
        state = "constant at" if direction == "input" else "unused by"
        return 0, 0, f"{state} {label}"
    return max(setups), min(holds) if holds else 0, ("from " if direction == "input" else "to ") + label


def write_sdc(top_v, synth_dir, out_sdc, units, commit):
    figures = {unit: read_figures(f"{synth_dir}/{unit}/io_figures.txt") for unit in units}
    top = Top(top_v, units)

    lines = [
        "# Layout constraints of the units, written by syn/pnr/io_budget.py from the",
        "# boundary figures of make synth-units (syn/pnr/io_figures.tcl), do not edit",
        f"# Syntheses of the RTL of commit {commit}",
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
        "# less their hold time (-min). Where the top muxes or gates a net, every",
        "# unit behind it counts and the worst figure is taken. Ports of the engine",
        f"# itself get {TOP_SETUP_PS} ps outside for setup and {TOP_HOLD_PS} ps for hold. "
        "A port that is",
        "# open, constant or unused on the other side gets 0 ps, and so does the hold",
        "# of an output whose loads have no hold check (RAM inputs).",
        "switch -- [current_design] {",
    ]

    for unit in units:
        groups = {}
        for port in sorted(figures[unit]):
            if port == "clk":
                continue
            direction = figures[unit][port][0]
            setup, hold, label = port_budget(top, figures, unit, port, direction)
            groups.setdefault((direction, label, setup, hold), []).append(port)

        lines.append(f"  {unit} {{")
        for (direction, label, setup, hold), ports in sorted(groups.items()):
            command = "set_input_delay" if direction == "input" else "set_output_delay"
            clock = "clk_in" if direction == "input" else "clk_out"
            selection = "[get_ports {" + " ".join(ports) + "}]"
            lines.append(f"    # {direction}s, {label}")
            lines.append(f"    {command} -max {setup} -clock {clock} {selection}")
            lines.append(f"    {command} -min {hold} -clock {clock} {selection}")
        lines.append("  }")

    lines.append("  default {")
    lines.append('    error "no boundary figures for [current_design]"')
    lines.append("  }")
    lines.append("}")

    with open(out_sdc, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def check_sdc(top_v, sdc, units):
    """Every port of every unit's RTL has a -max and a -min delay of its direction."""
    top = Top(top_v, units)
    for unit in units:
        directions = module_ports(f"rtl/{unit}.v")
        for port, expression in top.connections[unit].items():
            for net in identifiers(expression):
                if not net.isupper():
                    top.drivers(net) if directions[port] == "input" else top.loads(net)
    blocks = {}
    unit = None
    for line in open(sdc):
        match = re.match(r"^  (otoe_\w+) \{", line)
        if match:
            unit = match.group(1)
            blocks[unit] = {}
            continue
        match = re.match(r"^\s+set_(input|output)_delay -(max|min) -?\d+ -clock \w+ "
                         r"\[get_ports \{([^}]*)\}\]$", line)
        if match and unit:
            for port in match.group(3).split():
                blocks[unit].setdefault(port, set()).add((match.group(1), match.group(2)))
    errors = []
    for unit in units:
        if unit not in blocks:
            errors.append(f"{unit} has no block")
            continue
        for port, direction in sorted(module_ports(f"rtl/{unit}.v").items()):
            if port == "clk":
                continue
            if blocks[unit].get(port) != {(direction, "max"), (direction, "min")}:
                errors.append(f"{unit}.{port} has no {direction} delay pair")
        for port in sorted(set(blocks[unit]) - set(module_ports(f"rtl/{unit}.v"))):
            errors.append(f"{unit} has a delay on {port}, which is not a port")
    if errors:
        print("\n".join(f"io_budget: {sdc}: {error}" for error in errors), file=sys.stderr)
        fail(f"{sdc} does not match the RTL, run make pnr-sdc")


def main():
    if sys.argv[1] == "--check":
        top_v, sdc = sys.argv[2:4]
        check_sdc(top_v, sdc, sys.argv[4:])
        return
    top_v, synth_dir, out_sdc = sys.argv[1:4]
    commit = subprocess.run(["git", "log", "-1", "--format=%h", "--", "rtl"],
                            capture_output=True, text=True, check=True).stdout.strip()
    if subprocess.run(["git", "status", "--porcelain", "--", "rtl"],
                      capture_output=True, text=True, check=True).stdout.strip():
        commit += " with local changes"
    write_sdc(top_v, synth_dir, out_sdc, sys.argv[4:], commit)
    check_sdc(top_v, out_sdc, sys.argv[4:])


if __name__ == "__main__":
    main()
