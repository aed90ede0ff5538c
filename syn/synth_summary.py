#!/usr/bin/env python3
"""usage: synth_summary.py synth_stat.txt timing.txt
          synth_summary.py --units TOP LIMIT synth_stat.txt

The first form exits 1 when a report section is missing or a line cannot be
parsed, and 2 when the worst setup slack is negative. The second lists the
modules to time one by one: the largest whole subtrees of at most LIMIT cells
or without submodules, and the modules above them, whose own cells are left
untimed.
"""
import re
import sys


def fail(message):
    print(f"synth summary: {message}", file=sys.stderr)
    sys.exit(1)


class Stat:
    def __init__(self, path):
        self.local = {}
        self.children = {}
        self.whole = None
        section = None
        listing = None
        with open(path) as stat:
            for line in stat:
                text = line.rstrip("\n")
                heading = re.match(r"^=== (.+) ===$", text)
                if heading:
                    section = heading.group(1)
                    listing = None
                    if section != "design hierarchy":
                        if section in self.local:
                            fail(f"module {section} reported twice")
                        self.local[section] = 0
                        self.children[section] = {}
                    continue
                if section is None:
                    continue
                fields = text.split()
                counted = len(fields) == 3 and fields[0].isdigit()

                # the totals come after a listing whose indentation is not reliable
                if section == "design hierarchy":
                    if counted and fields[2] == "cells" and self.whole is None:
                        self.whole = int(fields[0])
                    continue

                # a module with no cells of its own prints no cells line
                if counted and fields[2] == "cells":
                    self.local[section] = int(fields[0])
                    listing = "cells"
                elif counted and fields[2] == "submodules":
                    listing = "submodules"
                elif counted and listing == "submodules" and fields[1] == "-":
                    self.children[section][fields[2]] = int(fields[0])
                elif len(fields) == 3 and fields[2] in ("cells", "submodules"):
                    fail(f"cannot parse the {fields[2]} line of {section}: {text.strip()}")
                elif listing == "submodules" and fields:
                    listing = None
        if not self.local:
            fail(f"no module sections in {path}")
        if self.whole is None:
            fail(f"no design hierarchy section in {path}")

        # the top is the one module that no other instantiates
        tops = [m for m in self.local if not any(m in c for c in self.children.values())]
        if len(tops) != 1:
            fail(f"expected one top module, found {', '.join(tops) or 'none'}")
        self.top = tops[0]
        if self.total(self.top) != self.whole:
            fail(f"{self.top}: {self.total(self.top)} cells from its parts, {self.whole} reported")

        self.parents = {}
        for module, subs in self.children.items():
            for sub, count in subs.items():
                self.parents.setdefault(sub, []).append((module, count))
        self.order = [self.top]
        for module in self.order:
            self.order.extend(sub for sub in self.children[module] if sub not in self.order)

    def total(self, module):
        if module not in self.local:
            fail(f"submodule {module} has no section")
        return self.local[module] + sum(n * self.total(sub)
                                        for sub, n in self.children[module].items())

    def instances(self, module):
        if module == self.top:
            return 1
        return sum(n * self.instances(parent) for parent, n in self.parents.get(module, []))

    def units(self, limit):
        timed = []
        untimed = []

        def visit(module):
            if module in timed or module in untimed:
                return
            # a module without submodules is timed whatever its size
            if self.total(module) <= limit or not self.children[module]:
                timed.append(module)
            else:
                untimed.append(module)
                for sub in self.children[module]:
                    visit(sub)

        visit(self.top)
        return timed, untimed


def read_timing(path):
    mode = None
    top = None
    timed = {}
    untimed = {}
    worst = []
    with open(path) as timing:
        for line in timing:
            text = line.rstrip("\n")
            fields = text.split()
            if not fields:
                continue
            try:
                if fields[0] == "mode" and fields[1] in ("flat", "units"):
                    mode = fields[1]
                    top = fields[2]
                elif fields[0] == "timed" and fields[2::2] == ["setup", "tns", "failing"]:
                    timed[fields[1]] = (float(fields[3]), float(fields[5]), int(fields[7]))
                elif fields[0] == "untimed" and len(fields) == 3:
                    untimed[fields[1]] = int(fields[2])
                elif fields[0] == "worst" and len(fields) == 8 and fields[6] == "->":
                    worst.append((float(fields[2]), float(fields[3]), int(fields[4]), fields[1],
                                  fields[5], fields[7]))
                else:
                    raise ValueError
            except (IndexError, ValueError):
                fail(f"cannot parse timing line: {text}")
    if mode is None:
        fail(f"no mode line in {path}")
    return mode, top, timed, untimed, worst


def list_units(top, limit, stat_path):
    stat = Stat(stat_path)
    if stat.top != top:
        fail(f"the synthesis report's top is {stat.top}, not {top}")
    timed, untimed = stat.units(limit)
    for module in untimed:
        print(f"untimed {module} {stat.local[module]}")
    for module in timed:
        print(f"time {module}")


def summarize(stat_path, timing_path):
    stat = Stat(stat_path)
    mode, top, timed, untimed, worst = read_timing(timing_path)
    if top != stat.top:
        fail(f"timing is for {top}, the synthesis report for {stat.top}")

    print(f"{'module':<64} {'instances':>9} {'cells each':>10} {'cells':>10}")
    for module in stat.order:
        count = stat.instances(module)
        print(f"{module:<64} {count:>9} {stat.total(module):>10} {count * stat.total(module):>10}")
    print(f"{'whole ' + top:<64} {'':>9} {'':>10} {stat.whole:>10}")
    print()

    if mode == "flat":
        if top not in timed:
            fail(f"flat timing has no result for {top}")
        print(f"timing: whole netlist of {top} at the slow corner")
    else:
        if top not in untimed:
            fail(f"module-by-module timing does not list {top} as untimed")
        missing = [sub for module in untimed for sub in stat.children[module]
                   if sub not in untimed and sub not in timed]
        if missing:
            fail(f"no timing result for {', '.join(missing)}")
        print("timing: module by module at the slow corner, with the port budgets of the SDC")
        for module, cells in untimed.items():
            print(f"  not timed: {cells} cells of {module} itself, outside its timed submodules")
    for module, (slack, tns, failing) in sorted(timed.items(), key=lambda item: item[1][0]):
        print(f"  {module:<62} setup {slack:9.1f} ps  tns {tns:11.1f} ps  {failing:6d} failing endpoints")
    if not worst:
        fail("no worst paths in the timing report")
    worst.sort()
    print()
    print(f"{'slack':>9} {'delay':>8} {'levels':>6}  module: start -> end")
    for slack, delay, levels, module, start, end in worst[:10]:
        print(f"{slack:9.1f} {delay:8.1f} {levels:6d}  {module}: {start} -> {end}")
    slack = min(result[0] for result in timed.values())
    print()
    if slack < 0:
        print(f"worst setup slack {slack:.1f} ps: FAILED")
        sys.exit(2)
    print(f"worst setup slack {slack:.1f} ps: met")


if len(sys.argv) == 5 and sys.argv[1] == "--units":
    try:
        limit = int(sys.argv[3])
    except ValueError:
        fail(f"cannot parse the limit {sys.argv[3]}")
    list_units(sys.argv[2], limit, sys.argv[4])
elif len(sys.argv) == 3:
    summarize(sys.argv[1], sys.argv[2])
else:
    fail("usage: synth_summary.py synth_stat.txt timing.txt | --units TOP LIMIT synth_stat.txt")
