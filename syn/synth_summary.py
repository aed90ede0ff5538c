#!/usr/bin/env python3
"""usage: synth_summary.py TOP TOP_FOLDER [UNIT_FOLDER ...]

Reads the synthesis and timing reports that syn/synth.sh leaves in the folder
of each job, where the job of TOP holds every unit as a black box, and prints
the cells of every module and of the whole and the worst setup slack. Exits 1
when a report or a section is missing or a line cannot be parsed, and 2 when
the worst setup slack is negative.
"""
import os
import re
import sys


def fail(message):
    print(f"synth summary: {message}", file=sys.stderr)
    sys.exit(1)


def unit_name(cell_type):
    return cell_type.split("$", 1)[0]


class Stat:
    def __init__(self, path):
        self.local = {}
        self.children = {}
        self.boxes = {}
        self.whole = None
        section = None
        listing = None
        try:
            stat = open(path)
        except OSError as error:
            fail(f"cannot read {path}: {error.strerror}")
        with stat:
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
                        self.boxes[section] = {}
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

                # a module with no cells of its own prints no cells line, and a
                # black box is a cell type without an area
                if counted and fields[2] == "cells":
                    self.local[section] = int(fields[0])
                    listing = "cells"
                elif counted and fields[2] == "submodules":
                    listing = "submodules"
                elif counted and listing == "submodules" and fields[1] == "-":
                    self.children[section][fields[2]] = int(fields[0])
                elif counted and listing == "cells" and fields[1] == "-":
                    self.boxes[section][fields[2]] = int(fields[0])
                elif len(fields) == 3 and fields[2] in ("cells", "submodules"):
                    fail(f"cannot parse the {fields[2]} line of {section}: {text.strip()}")
                elif listing == "submodules" and fields:
                    listing = None
        if not self.local:
            fail(f"no module sections in {path}")

        # yosys prints no hierarchy section for a design of one module
        if self.whole is None and len(self.local) == 1:
            self.whole = sum(self.local.values())
        if self.whole is None:
            fail(f"no design hierarchy section in {path}")

        # the top is the one module that no other instantiates
        tops = [m for m in self.local if not any(m in c for c in self.children.values())]
        if len(tops) != 1:
            fail(f"expected one top module in {path}, found {', '.join(tops) or 'none'}")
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

    def box_instances(self):
        counts = {}
        for module, boxes in self.boxes.items():
            for cell_type, count in boxes.items():
                unit = unit_name(cell_type)
                counts[unit] = counts.get(unit, 0) + count * self.instances(module)
        return counts


def read_timing(path, module):
    timed = None
    worst = []
    try:
        report = open(path)
    except OSError as error:
        fail(f"cannot read {path}: {error.strerror}")
    with report:
        for line in report:
            fields = line.split()
            if not fields or fields[0] not in ("timed", "worst"):
                continue
            try:
                if fields[0] == "timed" and len(fields) == 8 \
                        and fields[2::2] == ["setup", "tns", "failing"]:
                    timed = (float(fields[3]), float(fields[5]), int(fields[7]))
                elif fields[0] == "worst" and len(fields) == 8 and fields[6] == "->":
                    worst.append((float(fields[2]), float(fields[3]), int(fields[4]), fields[1],
                                  fields[5], fields[7]))
                else:
                    raise ValueError
            except ValueError:
                fail(f"cannot parse timing line of {path}: {line.strip()}")
    if timed is None:
        fail(f"no timed line for {module} in {path}")
    return timed, worst


def main():
    if len(sys.argv) < 3:
        fail(__doc__.splitlines()[0])
    top = sys.argv[1]
    jobs = {}
    for folder in sys.argv[2:]:
        module = os.path.basename(os.path.normpath(folder))
        stat = Stat(f"{folder}/reports/asap7/{module}/synth/synth_stat.txt")
        if stat.top != module:
            fail(f"the synthesis report in {folder} is for {stat.top}, not {module}")
        jobs[module] = (stat, *read_timing(f"{folder}/timing.rpt", module))
    if top not in jobs:
        fail(f"no job for {top}")

    # every black box of the top job must be a unit with a job of its own
    top_stat = jobs[top][0]
    boxes = top_stat.box_instances()
    missing = [unit for unit in boxes if unit not in jobs]
    if missing:
        fail(f"black boxes without a job: {', '.join(missing)}")
    unused = [unit for unit in jobs if unit != top and unit not in boxes]
    if unused:
        fail(f"jobs not instanced in {top}: {', '.join(unused)}")
    counts = {top: 1, **boxes}

    print(f"{'module':<72} {'instances':>9} {'cells each':>10} {'cells':>10}")
    whole = top_stat.whole - sum(boxes.values())
    for job, (stat, _, _) in jobs.items():
        for module in stat.order:
            count = counts[job] * stat.instances(module)
            print(f"{module:<72} {count:>9} {stat.total(module):>10} "
                  f"{count * stat.total(module):>10}")
        if job != top:
            whole += counts[job] * stat.whole
    print(f"{'whole ' + top:<72} {'':>9} {'':>10} {whole:>10}")
    if boxes:
        print(f"The modules of the {top} job count each unit instance inside them as one cell, "
              "and the whole counts the units' own cells instead.")
    print()

    print("timing: each job at the slow corner with the port budgets of the SDC; the job of "
          f"{top} holds the units as black boxes")
    for job, (_, (slack, tns, failing), _) in sorted(jobs.items(), key=lambda item: item[1][1][0]):
        print(f"  {job:<70} setup {slack:9.1f} ps  tns {tns:11.1f} ps  {failing:6d} failing endpoints")
    worst = sorted(path for _, _, paths in jobs.values() for path in paths)
    if not worst:
        fail("no worst paths in the timing reports")
    print()
    print(f"{'slack':>9} {'delay':>8} {'levels':>6}  module: start -> end")
    for slack, delay, levels, module, start, end in worst[:10]:
        print(f"{slack:9.1f} {delay:8.1f} {levels:6d}  {module}: {start} -> {end}")
    slack = min(timed[0] for _, timed, _ in jobs.values())
    print()
    if slack < 0:
        print(f"worst setup slack {slack:.1f} ps: FAILED")
        sys.exit(2)
    print(f"worst setup slack {slack:.1f} ps: met")


if __name__ == "__main__":
    main()
