#!/usr/bin/env python3
"""Station check of make elab: elab_stations.py NAME RTL.json SYNTH.json TOP KIND[,KIND]

Every flop bit under an instance of a station module KIND, counted by its
names in the netlist before optimisation (RTL.json), must come out of the
flattening synthesis (SYNTH.json) as a flop of its own or as a constant or
unused bit. Two stations whose registers synthesis merged show one flop
behind both their names."""
import json
import re
import sys
from collections import defaultdict

name, rtl_path, synth_path, top, kinds = sys.argv[1:6]
kinds = kinds.split(",")
flop = re.compile(r"\$_?(AL|A|S)?DFF|\$_?FF_?$", re.IGNORECASE)


def public(net):
    return not net.startswith("$")


# REGISTER BITS BEFORE OPTIMISATION
rtl = json.load(open(rtl_path))["modules"]
registers = defaultdict(list)  # station -> the names of each bit


def collect(module, path, station):
    if module.split("$", 1)[0] in kinds:
        station = ".".join(path)
    nets = rtl[module]["netnames"]
    for cell_name, cell in rtl[module]["cells"].items():
        if cell["type"] in rtl:
            collect(cell["type"], path + [cell_name], station)
        elif station is not None and flop.match(cell["type"]):
            for bit in cell["connections"]["Q"]:
                registers[station].append([(".".join(path + [net]), wire["bits"].index(bit))
                                           for net, wire in nets.items()
                                           if public(net) and bit in wire["bits"]])


collect(top, [], None)

# NETS AFTER SYNTHESIS
# Kept cells are walked into, so that a net has one number in the whole unit.
synth = json.load(open(synth_path))["modules"]
names = {}
flops = {}  # net -> flop bit that drives it
driven = set()
count = 0


def walk(module, path, outside):
    local = {}

    def number(bit):
        global count
        if isinstance(bit, str):
            return bit
        if bit not in local:
            count += 1
            local[bit] = count
        return local[bit]

    for port, wire in synth[module]["ports"].items():
        for bit, outer in zip(wire["bits"], outside.get(port, [])):
            local[bit] = outer
    for net, wire in synth[module]["netnames"].items():
        if public(net):
            names[".".join(path + [net])] = [number(bit) for bit in wire["bits"]]
    for cell_name, cell in synth[module]["cells"].items():
        connections = {port: [number(bit) for bit in bits]
                       for port, bits in cell["connections"].items()}
        if cell["type"] in synth and not synth[cell["type"]]["attributes"].get("blackbox"):
            walk(cell["type"], path + [cell_name], connections)
            continue
        for port, bits in connections.items():
            if cell.get("port_directions", {}).get(port) == "output":
                driven.update(bits)
        if flop.match(cell["type"]):
            for index, bit in enumerate(connections["Q"]):
                flops[bit] = (".".join(path + [cell_name]), index)


walk(top, [], {})

# BITS TO FLOPS
bits = removed = 0
owners = defaultdict(set)  # flop bit -> stations it serves
faults = []
for station, register in sorted(registers.items()):
    for aliases in register:
        bits += 1
        found = {names[net][index] for net, index in aliases if net in names}
        if len(found) != 1:
            faults.append(f"{station}: a register bit has {len(found)} nets after synthesis")
            continue
        net = found.pop()
        if isinstance(net, str) or net not in driven:
            removed += 1
        elif net in flops:
            owners[flops[net]].add(station)
        else:
            faults.append(f"{station}: {aliases[0][0]}[{aliases[0][1]}] is driven by logic")
shared = defaultdict(int)  # stations -> flops they share
for stations in owners.values():
    if len(stations) > 1:
        shared[tuple(sorted(stations))] += 1
for stations, flops_shared in list(shared.items())[:3]:
    more = f" and {len(stations) - 2} more" if len(stations) > 2 else ""
    noun = "flop" if flops_shared == 1 else "flops"
    faults.append(f"{flops_shared} {noun} shared by {stations[0]}, {stations[1]}{more}")
summary = (f"{len(registers)} stations, {bits} register bits, {len(owners)} flops, "
           f"{removed} constant or unused")
if bits and len(owners) == bits - removed and not faults:
    print(f"elab stations {name}: {summary}")
else:
    print("\n".join(faults[:6]))
    print(f"elab stations {name}: FAILED ({summary}, {sum(shared.values())} shared)")
    sys.exit(1)
