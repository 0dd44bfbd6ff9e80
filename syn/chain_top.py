#!/usr/bin/env python3
# =============================================================================
# chain_top.py : netlist top joining units as saw_top does
# =============================================================================
"""Usage: chain_top.py <saw_top.sv> <top name> <netlist>...

Writes to standard output a structural top that instantiates the module of
each synthesized netlist once and joins their ports with the nets of saw_top
that connect two of them. The clock and reset become ports of the top, and
every other port is left open. The script fails on a unit that saw_top does
not instantiate, a port it cannot match, or a pair of units with no net
between them.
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


def top_connections(path, module):
    text = open(path, encoding="utf-8").read()
    match = re.search(rf"\b{module}\s+(?:#\s*\(.*?\)\s*)?(u_\w+)\s*\((.*?)\);", text, re.S)
    if not match:
        fail(f"saw_top has no instance of {module}")
    connections = {}
    for port, net in re.findall(r"\.(\w+)\s*\(\s*([^()]*?)\s*\)", match.group(2)):
        connections[port] = net
    return match.group(1), connections


def main():
    if len(sys.argv) < 4:
        fail(__doc__.splitlines()[0])
    top_rtl, top_name = sys.argv[1], sys.argv[2]
    units = []
    for netlist in sys.argv[3:]:
        module, ports = netlist_ports(netlist)
        instance, connections = top_connections(top_rtl, module)
        if set(connections) != set(ports):
            fail(f"ports of {module} differ between saw_top and {netlist}")
        units.append((module, instance, ports, connections))

    # Nets with a driver and a reader among the units
    drivers = {}
    readers = {}
    for module, _, ports, connections in units:
        for port, net in connections.items():
            if not re.fullmatch(r"\w+", net):
                continue
            side = drivers if ports[port][0] == "output" else readers
            side.setdefault(net, []).append((module, port, ports[port][1]))
    joined = {}
    for net, ends in drivers.items():
        if net in readers:
            widths = {width for _, _, width in ends + readers[net]}
            if len(widths) != 1:
                fail(f"net {net} joins ports of different widths")
            joined[net] = widths.pop()
    modules = {module for module, *_ in units}
    for module in modules:
        if len(modules) > 1 and not any(
                module in {m for m, _, _ in drivers[n] + readers[n]} for n in joined):
            fail(f"{module} shares no net with the other units")

    lines = [f"module {top_name} (i_clk, i_rst_n);", "  input i_clk;", "  input i_rst_n;"]
    for net, width in sorted(joined.items()):
        lines.append(f"  wire [{width - 1}:0] {net};")
    for module, instance, ports, connections in units:
        pins = []
        for port in ports:
            net = connections[port]
            if port in ("i_clk", "i_rst_n"):
                pins.append(f".{port}({port})")
            elif net in joined:
                pins.append(f".{port}({net})")
            else:
                pins.append(f".{port}()")
        lines.append(f"  {module} {instance} (")
        lines.append(",\n".join(f"    {pin}" for pin in pins))
        lines.append("  );")
    lines.append("endmodule")
    print("\n".join(lines))


if __name__ == "__main__":
    main()
