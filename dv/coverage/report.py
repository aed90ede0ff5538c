#!/usr/bin/env python3
"""Merge the coverage files of make test and report the RTL's figures.

usage: report.py BUILD_DIR tests.lst...
"""
import os
import re
import subprocess
import sys

TARGET = 90.0
BRANCH_KINDS = {"if", "else", "elsif", "case"}

build = sys.argv[1]
test_lists = sys.argv[2:]
root = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
problems = []


def known_issues():
    known = {}
    with open(os.path.join(root, "dv", "known_issues.lst")) as lst:
        for line in lst:
            line = line.split("#", 1)[0].strip()
            if line:
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def tests():
    found = []
    for path in test_lists:
        with open(path) as lst:
            for line in lst:
                fields = line.split("#", 1)[0].split()
                if fields:
                    found.append((fields[0], fields[1] if len(fields) > 1 else ""))
    return found


def built_with_coverage(name):
    """False only when the build's makefile says it has no coverage."""
    folder = os.path.join(build, name)
    if not name or not os.path.isdir(folder):
        return True
    for entry in os.listdir(folder):
        if entry.endswith("_classes.mk"):
            with open(os.path.join(folder, entry)) as mk:
                for line in mk:
                    if line.split() == ["VM_COVERAGE", "=", "0"]:
                        return False
    return True


def exclusions():
    table = {}
    path = os.path.join(root, "dv", "coverage", "exclusions.tsv")
    with open(path) as tsv:
        for number, line in enumerate(tsv, 1):
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 3 or not fields[2].strip():
                problems.append(f"exclusions.tsv line {number}: needs file, line text and reason")
                continue
            source, text, _ = fields
            with open(os.path.join(root, source)) as rtl:
                hits = [n for n, t in enumerate(rtl, 1) if t.strip() == text.strip()]
            if not hits:
                problems.append(f"exclusions.tsv line {number}: text not found in {source}")
            table.setdefault(source, set()).update(hits)
    return table


def span_lines(span, line):
    if not span:
        return []
    lines = []
    for part in span.split(","):
        low, _, high = part.partition("-")
        lines.extend(range(int(low), int(high or low) + 1))
    return lines


known = known_issues()

# one coverage file per test, written by run_suite.sh, except on builds without coverage
inputs = []
skipped = {}
coverage_builds = {}
for name, bin_name in tests():
    if bin_name not in coverage_builds:
        coverage_builds[bin_name] = built_with_coverage(bin_name)
    path = os.path.join(build, "coverage", name + ".dat")
    if not coverage_builds[bin_name]:
        skipped[bin_name] = skipped.get(bin_name, 0) + 1
        if os.path.isfile(path):
            problems.append(f"coverage file {path} from {bin_name}, a build without coverage")
    elif os.path.isfile(path):
        inputs.append(path)
    elif name in known:
        print(f"no coverage from {name}, a known issue that stops with $fatal")
    else:
        problems.append(f"missing coverage file {path}")
for bin_name, count in sorted(skipped.items()):
    print(f"no coverage file read from {bin_name}, built without coverage ({count} tests)")
if not inputs:
    problems.append("no coverage files")
    print("\n".join(problems))
    sys.exit(1)

merged = os.path.join(build, "coverage", "merged.dat")
try:
    subprocess.run(["verilator_coverage", "--write", merged] + inputs, check=True)
except (OSError, subprocess.CalledProcessError) as error:
    print(f"verilator_coverage failed: {error}")
    sys.exit(1)

excluded = exclusions()
point = re.compile(r"^C '(.*)' (\d+)$")
branches = {}
lines = {}
covers = {}
with open(merged, encoding="latin-1") as dat:
    for number, text in enumerate(dat, 1):
        text = text.rstrip("\n")
        if text.startswith("#") or not text:
            continue
        match = point.match(text)
        if not match:
            problems.append(f"{merged} line {number} not parsed: {text[:80]}")
            continue
        keys = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        count = int(match.group(2))
        source, kind, what = keys.get("f", ""), keys.get("t", ""), keys.get("o", "")
        line = int(keys.get("l", "0"))
        if kind == "user":
            label = f"{what} ({os.path.basename(source)}:{line})"
            covers[label] = covers.get(label, 0) + count
            continue
        if kind == "covergroup":
            label = keys.get("h", "")
            covers[label] = covers.get(label, 0) + count
            continue
        if kind not in ("line", "branch"):
            problems.append(f"{merged} line {number}: coverage type {kind!r} not handled")
            continue
        if not source.startswith("rtl/") or line in excluded.get(source, ()):
            continue
        for covered in span_lines(keys.get("S", ""), line):
            if covered not in excluded.get(source, ()):
                file_lines = lines.setdefault(source, {})
                file_lines[covered] = file_lines.get(covered, 0) + count
        if kind == "branch" or what in BRANCH_KINDS:
            key = (line, keys.get("n", ""), what)
            file_branches = branches.setdefault(source, {})
            file_branches[key] = file_branches.get(key, 0) + count


def figure(hit, total):
    return 100.0 * hit / total if total else 100.0


print(f"{'file':30} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}")
totals = [0, 0, 0, 0]
for source in sorted(set(lines) | set(branches)):
    counts = lines.get(source, {}).values(), branches.get(source, {}).values()
    row = [sum(1 for c in counts[0] if c), len(counts[0]), sum(1 for c in counts[1] if c),
           len(counts[1])]
    totals = [a + b for a, b in zip(totals, row)]
    print(f"{source:30} {row[0]:>6}/{row[1]:<6} {figure(row[0], row[1]):6.1f} "
          f"{row[2]:>6}/{row[3]:<6} {figure(row[2], row[3]):6.1f}")
line_figure = figure(totals[0], totals[1])
branch_figure = figure(totals[2], totals[3])
print(f"{'total':30} {totals[0]:>6}/{totals[1]:<6} {line_figure:6.1f} "
      f"{totals[2]:>6}/{totals[3]:<6} {branch_figure:6.1f}")
for name in sorted(os.listdir(os.path.join(root, "rtl"))):
    if name.endswith(".sv") and f"rtl/{name}" not in lines and f"rtl/{name}" not in branches:
        print(f"rtl/{name}: no line or branch point")

for figure_name, value in (("coverage_lines", line_figure), ("coverage_branches", branch_figure)):
    if value < TARGET:
        if figure_name in known:
            print(f"known issue: {figure_name} {value:.1f}% below {TARGET:.0f}%: {known[figure_name]}")
        else:
            problems.append(f"{figure_name} {value:.1f}% below {TARGET:.0f}%")

print()
print("cover property hits")
for label in sorted(covers):
    print(f"{covers[label]:>10}  {label}")
    name = label.split(" ", 1)[0]
    if covers[label] == 0:
        if name in known:
            print(f"known issue: {name} not hit: {known[name]}")
        else:
            problems.append(f"cover property {label} not hit")
if not covers:
    problems.append("no cover property in the coverage files")

if problems:
    print("\n".join(problems))
    print(f"coverage: FAILED, {len(problems)} problems")
    sys.exit(1)
print("coverage: passed")
