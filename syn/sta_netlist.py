#!/usr/bin/env python3
"""Writes the top's netlist of a make synth run ready to link with the unit netlists.

usage: sta_netlist.py <synth folder of the top> <output netlist> [node ...]
"""
import re
import sys
from pathlib import Path


def netlist(synth, module):
    return synth / module / "results/asap7" / module / "synth/1_2_yosys.v"


def main():
    if len(sys.argv) < 3:
        sys.exit(__doc__.strip().splitlines()[-1])
    synth = Path(sys.argv[1])
    output = Path(sys.argv[2])
    nodes = set(sys.argv[3:])
    top = synth.name
    units = re.findall(r"^blackbox (\S+)", (synth / "blackbox_units.tcl").read_text(), re.M)
    if not units:
        sys.exit(f"sta: no units in {synth / 'blackbox_units.tcl'}")
    text = netlist(synth, top).read_text()

    # The top's job names each black box after its parameter set (an escaped
    # identifier such as \cmg_waiter$cmg_small.u_top...), and each unit's own
    # job names its module plainly.
    for unit in units:
        text = re.sub(r"\\" + re.escape(unit) + r"\$\S* ", unit + " ", text)
        if not re.search(rf"^ *{unit} ", text, re.M):
            sys.exit(f"sta: {top} instances no {unit}")

    if nodes:
        text = keep_nodes(synth, text, units, nodes)
    output.write_text(text)


# The units of nodes not listed become empty modules with the unit's ports, so
# that a build too large for memory can be timed around the nodes listed. Both
# slices share one module body, so the slices outside get a copy of it.
def keep_nodes(synth, text, units, nodes):
    outside = []
    for unit in units:
        body = netlist(synth, unit).read_text()
        start = re.search(rf"^module {unit}\(", body, re.M)
        if not start:
            sys.exit(f"sta: no module {unit} in its netlist")
        semicolon = body.index(";", start.end())
        end = body.index("\nendmodule", semicolon)
        ports = re.findall(r"^ *(?:input|output|inout) .*$", body[semicolon:end], re.M)
        header = body[start.start():semicolon + 1].replace(unit, unit + "_outside", 1)
        outside.append("\n".join([header] + ports + ["endmodule", ""]))
    pattern = "|".join(map(re.escape, units))

    def instance(match):
        if match.group(4) in nodes:
            return match.group(0)
        return f"{match.group(1)}{match.group(2)}_outside {match.group(3)}"

    text = re.sub(rf"^( *)({pattern}) +(\\gen_node\[(\d+)\]\.\S+ )", instance, text, flags=re.M)

    slice_line = r"^( *)\\(cmg_slice\$\S*) +(\\gen_node\[(\d+)\]\.gen_slice\.u_slice )"
    slices = re.findall(slice_line, text, re.M)
    if len({module for _, module, _, _ in slices}) != 1:
        sys.exit("sta: the slices do not share one module")
    module = slices[0][1]
    start = text.index(f"module \\{module} ")
    body = text[start:text.index("\nendmodule", start) + len("\nendmodule")]
    body = body.replace(f"module \\{module} ", "module cmg_slice_outside ", 1)
    body = re.sub(rf"^( *)({pattern}) ", r"\1\2_outside ", body, flags=re.M)

    def slice_instance(match):
        if match.group(4) in nodes:
            return match.group(0)
        return f"{match.group(1)}cmg_slice_outside {match.group(3)}"

    text = re.sub(slice_line, slice_instance, text, flags=re.M)
    return "\n".join([text, body] + outside)


if __name__ == "__main__":
    main()
