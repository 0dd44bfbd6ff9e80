#!/usr/bin/env python3
# =============================================================================
# chain_top.py : netlist top joining units as saw_top does
# =============================================================================
"""Usage: chain_top.py <saw_top.sv> <top name> <netlist>...

Writes to standard output a structural top that instantiates the module of
each synthesized netlist once and joins their ports with the nets of saw_top
that connect two of them. A unit placed in a generate loop is taken as its
first copy. The clock and reset become inputs of the top, and a unit output
that saw_top drives onto a block output becomes an output of the top. Every
other port is left open. The script fails on a unit that saw_top does not
instantiate, a port it cannot match, or a unit that shares no net with the
others.
"""

import re
import sys


def fail(message):
    sys.exit(f"chain_top: FAIL: {message}")


def netlist_ports(path):
    text = open(path, encoding="utf-8").read()
    match = re.search(r"^module\s+(\w+)\s*\(", text, re.M)
    if not match:
        fail(f"no module in {path}")
    ports = {}
    for direction, width, name in re.findall(
            r"^\s*(input|output)\s+(?:\[(\d+):0\]\s+)?(\w+)\s*;", text, re.M):
        ports[name] = (direction, int(width) + 1 if width else 1)
    if not ports:
        fail(f"no ports in {path}")
    return match.group(1), ports


def block_outputs(text):
    header = text[:text.index(");")]
    return set(re.findall(r"^\s*output\s+[^;]*?(\w+)\s*(?:\[[^\]]*\])?\s*,?\s*$", header, re.M))


def top_connections(text, module):
    """Instance name and port connections, each connection as (net, first
    bit) or None where the expression is not a net or its first copy."""
    genvars = set(re.findall(r"\bgenvar\s+(\w+)", text))
    match = re.search(rf"\b{module}\s+(?:#\s*\(.*?\)\s*)?(u_\w+)\s*\((.*?)\);", text, re.S)
    if not match:
        fail(f"saw_top has no instance of {module}")
    connections = {}
    for port, expression in re.findall(r"\.(\w+)\s*\(\s*([^()]*?)\s*\)", match.group(2)):
        whole = re.fullmatch(r"(\w+)", expression)
        element = re.fullmatch(r"(\w+)\s*\[\s*(\w+)\s*\]", expression)
        if whole:
            connections[port] = (whole.group(1), None)
        elif element and element.group(2) in genvars:
            connections[port] = (element.group(1), 0)
        else:
            connections[port] = None
    return match.group(1), connections


def main():
    if len(sys.argv) < 4:
        fail(__doc__.splitlines()[0])
    text = re.sub(r"//[^\n]*", "", open(sys.argv[1], encoding="utf-8").read())
    top_name = sys.argv[2]
    outputs = block_outputs(text)
    units = []
    for netlist in sys.argv[3:]:
        module, ports = netlist_ports(netlist)
        instance, connections = top_connections(text, module)
        if set(connections) != set(ports):
            fail(f"ports of {module} differ between saw_top and {netlist}")
        units.append((module, instance, ports, connections))

    # Nets with a driver and a reader among the units
    drivers, readers, widths = {}, {}, {}
    for module, _, ports, connections in units:
        for port, connection in connections.items():
            if connection is None:
                continue
            net, first = connection
            width = ports[port][1]
            side = drivers if ports[port][0] == "output" else readers
            side.setdefault(net, set()).add(module)
            widths.setdefault(net, set()).add((first, width))
    joined = {}
    for net in set(drivers) & set(readers):
        wholes = {width for first, width in widths[net] if first is None}
        if len(wholes) > 1:
            fail(f"net {net} joins ports of different widths")
        joined[net] = max(width if first is None else first + width
                          for first, width in widths[net])
    modules = {module for module, *_ in units}
    for module in modules:
        if len(modules) > 1 and not any(
                module in drivers[n] | readers[n] for n in joined):
            fail(f"{module} shares no net with the other units")

    # Block outputs driven by the units
    promoted = {}
    for module, _, ports, connections in units:
        for port, connection in connections.items():
            if connection and ports[port][0] == "output" and connection[0] in outputs:
                promoted[connection[0]] = ports[port][1]

    names = ["i_clk", "i_rst_n"] + sorted(promoted)
    lines = [f"module {top_name} ({', '.join(names)});", "  input i_clk;", "  input i_rst_n;"]
    for net, width in sorted(promoted.items()):
        lines.append(f"  output [{width - 1}:0] {net};")
    for net, width in sorted(joined.items()):
        if net in promoted:
            continue
        lines.append(f"  wire [{width - 1}:0] {net};")
    for module, instance, ports, connections in units:
        pins = []
        for port, (_, width) in ports.items():
            connection = connections[port]
            if port in ("i_clk", "i_rst_n"):
                pins.append(f".{port}({port})")
            elif connection and (connection[0] in joined or connection[0] in promoted):
                net, first = connection
                if first is None or connection[0] in promoted:
                    pins.append(f".{port}({net})")
                else:
                    pins.append(f".{port}({net}[{first + width - 1}:{first}])")
            else:
                pins.append(f".{port}()")
        lines.append(f"  {module} {instance} (")
        lines.append(",\n".join(f"    {pin}" for pin in pins))
        lines.append("  );")
    lines.append("endmodule")
    print("\n".join(lines))


if __name__ == "__main__":
    main()
