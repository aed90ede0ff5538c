#!/usr/bin/env python3
"""usage: node_netlist.py TOP_NETLIST OUTPUT --units UNIT... --gates PATH... --netlists FILE...

Copies the netlist of the top's glue, in which every unit is a black box, and
binds each unit instance either to the unit's own netlist (under the unit's
name) when its path starts with one of the gate paths, or to <unit>_rtl
otherwise. A module that holds both kinds in different instances is copied once
per binding. Then counts the ASAP7 cells and macros below every unit instance
over all the netlists given and fails unless each gate path holds cells and no
other unit instance does.
"""
import argparse
import re
import sys

# type, name and an opening parenthesis, which the first connection may follow
INSTANCE = re.compile(r"^(\s+)(\S+)(\s+)(\S+)(\s+\()(\s*\..*)?$")
MODULE = re.compile(r"^module (\S+?)\s*\(")
CELL = "_ASAP7_75t_"
MACRO = "fakeregfile_128x64"


def read_modules(path):
    """Module name to its lines, in file order."""
    modules = {}
    name = None
    with open(path) as netlist:
        for line in netlist:
            match = MODULE.match(line)
            if match:
                name = match.group(1)
                if name in modules:
                    sys.exit(f"node_netlist: module {name} twice in {path}")
                modules[name] = []
            if name is not None:
                modules[name].append(line)
            if line.startswith("endmodule"):
                name = None
    return modules


def instances(lines):
    for index, line in enumerate(lines):
        match = INSTANCE.match(line)
        if match and match.group(2) not in ("module", "input", "output", "wire", "reg"):
            yield index, match.group(2), match.group(4)


def plain(name):
    return name[1:] if name.startswith("\\") else name


def unit_of(kind, units):
    for unit in units:
        if kind == unit or kind.startswith(f"\\{unit}$"):
            return unit
    return None


def bind(top_modules, top, units, gates):
    """Write out every module reached from top with its unit instances bound."""
    variants = {}
    output = []
    bound = []

    def is_gate(path):
        return any(path == gate or path.startswith(gate + ".") for gate in gates)

    def visit(module, path):
        lines = list(top_modules[module])
        choices = []
        for index, kind, name in instances(lines):
            where = f"{path}.{plain(name)}" if path else plain(name)
            unit = unit_of(kind, units)
            if unit is not None:
                choice = unit if is_gate(where) else f"{unit}_rtl"
                bound.append((where, choice))
            elif kind in top_modules:
                choice = visit(kind, where)
            else:
                continue
            lines[index] = INSTANCE.sub(lambda m: m.group(1) + choice + m.group(3) + m.group(4)
                                        + m.group(5) + (m.group(6) or ""), lines[index])
            choices.append(choice)
        key = tuple(choices)
        known = variants.setdefault(module, {})
        if key not in known:
            name = module if not known else f"{module}$binding{len(known)}"
            known[key] = name
            if name != module:
                lines[0] = lines[0].replace(f"module {module}", f"module {name}", 1)
            output.extend(lines)
        return known[key]

    visit(top, "")
    return output, bound


def count_cells(modules):
    memo = {}

    def count(module):
        if module not in memo:
            cells = macros = 0
            for _, kind, _ in instances(modules[module]):
                if kind in modules:
                    sub_cells, sub_macros = count(kind)
                    cells += sub_cells
                    macros += sub_macros
                elif CELL in kind:
                    cells += 1
                elif kind == MACRO:
                    macros += 1
            memo[module] = (cells, macros)
        return memo[module]

    return count


def main():
    parser = argparse.ArgumentParser(usage=__doc__.splitlines()[0])
    parser.add_argument("top_netlist")
    parser.add_argument("output")
    parser.add_argument("--top", default="cmg_small")
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--gates", nargs="+", required=True)
    parser.add_argument("--netlists", nargs="+", required=True)
    args = parser.parse_args()

    top_modules = read_modules(args.top_netlist)
    if args.top not in top_modules:
        sys.exit(f"node_netlist: no module {args.top} in {args.top_netlist}")
    lines, bound = bind(top_modules, args.top, args.units, args.gates)
    with open(args.output, "w") as out:
        out.writelines(lines)

    # every module of the simulation, the bound top first
    modules = read_modules(args.output)
    for path in args.netlists:
        for name, body in read_modules(path).items():
            if name in modules:
                sys.exit(f"node_netlist: module {name} defined twice, again in {path}")
            modules[name] = body
    count = count_cells(modules)

    status = 0
    print(f"{'instance':<48} {'module':<20} {'cells':>8} {'macros':>6}  form")
    total_gates = total_words = 0
    for gate in args.gates:
        if not any(path == gate or path.startswith(gate + ".") for path, _ in bound):
            print(f"node_netlist: no unit instance at or below {gate}")
            status = 1
    def natural(item):
        return [int(part) if part.isdigit() else part for part in re.split(r"(\d+)", item[0])]

    for path, choice in sorted(bound, key=natural):
        if choice not in modules:
            print(f"node_netlist: {path} is bound to {choice}, which no netlist defines")
            status = 1
            continue
        cells, macros = count(choice)
        gate = not choice.endswith("_rtl")
        form = "gates" if gate else "Yosys word level"
        print(f"{path:<48} {choice:<20} {cells:>8} {macros:>6}  {form}")
        if gate and cells == 0:
            print(f"node_netlist: {path} should be gates but holds no ASAP7 cell")
            status = 1
        if not gate and cells != 0:
            print(f"node_netlist: {path} should be word level but holds {cells} ASAP7 cells")
            status = 1
        if gate:
            total_gates += cells
        else:
            total_words += 1
    glue = count(args.top)[0] - total_gates
    print(f"ASAP7 cells: {total_gates} in the gate-level units, {glue} in the glue of the top, "
          f"{count(args.top)[0]} in all; {total_words} unit instances at word level")
    return status


if __name__ == "__main__":
    sys.exit(main())
