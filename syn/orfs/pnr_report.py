#!/usr/bin/env python3
"""usage: pnr_report.py <unit folder> [<unit folder> ...]

Prints one line per laid-out unit from the reports that syn/orfs/run_pnr.sh
leaves in the unit's work folder, and goes on to the next folder when one
cannot be read. Exits 1 when a report or one of its lines is missing or cannot
be parsed, else 2 when a unit has a negative slack, a router DRC violation, an
unrouted net, or an unplaced macro, an open macro input or a cell in a macro
halo.
"""
import json
import re
import sys

CHECKS = [("setup", "WC"), ("hold", "WC"), ("setup", "BC"), ("hold", "BC")]


class ReportError(Exception):
    pass


def fail(message):
    raise ReportError(message)


def read(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError as error:
        fail(f"cannot read {path}: {error.strerror}")


def signoff(path):
    figures = {}
    patterns = {
        "cells": r"cells (\d+)",
        "macros": r"macros (\d+)",
        "area": r"area (\d+\.\d)",
        "unrouted": r"unrouted (\d+)",
        "unplaced_macros": r"unplaced_macros (\d+)",
        "open_macro_inputs": r"open_macro_inputs (\d+)",
        "cells_in_halos": r"cells_in_halos (\d+)",
    }
    for line in read(path).splitlines():
        if re.match(r"\[ERROR|Error", line):
            fail(f"{path}: {line}")
        word = line.split(" ", 1)[0]
        if word in patterns:
            match = re.fullmatch(patterns[word], line)
            if not match:
                fail(f"{path}: cannot parse: {line}")
            figures[word] = float(match.group(1))
        elif word in ("setup", "hold"):
            match = re.fullmatch(r"(setup|hold) (WC|BC) (-?\d+\.\d) failing (\d+) \S+ -> \S+", line)
            if not match:
                fail(f"{path}: cannot parse: {line}")
            figures[(match.group(1), match.group(2))] = (float(match.group(3)), int(match.group(4)))
    for key in list(patterns) + CHECKS:
        if key not in figures:
            fail(f"{path}: no {' '.join(key) if isinstance(key, tuple) else key} line")
    return figures


def drc_count(folder, unit):
    # the router's last violation report and its metric must agree
    report = read(f"{folder}/reports/asap7/{unit}/pnr/5_route_drc.rpt")
    listed = len(re.findall(r"^\s*violation type:", report, re.MULTILINE))
    metrics = json.loads(read(f"{folder}/logs/asap7/{unit}/pnr/5_2_route.json"))
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        fail(f"{unit}: no {key} in 5_2_route.json")
    if int(metrics[key]) != listed:
        fail(f"{unit}: {metrics[key]} router violations counted, {listed} listed in 5_route_drc.rpt")
    return listed


def row(folder):
    fields = read(f"{folder}/unit.txt").split()
    if not fields:
        fail(f"{folder}/unit.txt is empty")
    unit, params = fields[0], fields[1:]
    figures = signoff(f"{folder}/signoff.rpt")
    drc = drc_count(folder, unit)
    slacks = [figures[key][0] for key in CHECKS]
    failing = sum(figures[key][1] for key in CHECKS)
    macro_faults = sum(figures[key] for key in ("unplaced_macros", "open_macro_inputs",
                                                "cells_in_halos"))
    met = (min(slacks) >= 0 and failing == 0 and drc == 0 and figures["unrouted"] == 0
           and macro_faults == 0)
    line = (f"{unit:<18} {' '.join(params) or '-':<24} {figures['cells']:>7.0f} "
            f"{figures['macros']:>6.0f} {figures['area']:>9.1f} "
            + " ".join(f"{slack:>{width}.1f}" for slack, width in zip(slacks, (9, 8, 9, 8)))
            + f" {drc:>4} {figures['unrouted']:>8.0f}  {'met' if met else 'MISSED'}"
            + (f" ({macro_faults:.0f} macro faults)" if macro_faults else ""))
    return line, met


def main():
    if len(sys.argv) < 2:
        print(__doc__.splitlines()[0], file=sys.stderr)
        sys.exit(1)
    print(f"{'unit':<18} {'top parameters':<24} {'cells':>7} {'macros':>6} {'area um2':>9} "
          f"{'setup WC':>9} {'hold WC':>8} {'setup BC':>9} {'hold BC':>8} {'DRC':>4} "
          f"{'unrouted':>8}  result")
    unreadable = False
    missed = False
    for folder in sys.argv[1:]:
        try:
            line, met = row(folder)
        except ReportError as error:
            print(f"{folder.rstrip('/').split('/')[-1]:<18} NO REPORT: {error}")
            unreadable = True
            continue
        print(line)
        missed = missed or not met
    sys.exit(1 if unreadable else 2 if missed else 0)


if __name__ == "__main__":
    main()
