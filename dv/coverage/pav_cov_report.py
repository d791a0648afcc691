#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# pav_cov_report.py
# Line, branch and cover point report of RTL
# -----------------------------------------------------------------------------
"""Reads a merged coverage database and writes the coverage report.

Exit status 1 when a figure is below the minimum, a cover point was never
hit, a checker of the test plan has no cover point in the database or a
checker with cover points is missing from the test plan, an exclusion has no
reason, or a line of the database, the exclusion list or the test plan's
cover point table cannot be read.
"""

import argparse
import fnmatch
import os
import re
import sys
from collections import defaultdict

SECTIONS = ("Exclusions", "Lines and branches", "Cover points", "Largest uncovered regions")


class ReportError(Exception):
    pass


# -----------------------------------------------------------------------------
# Database
# -----------------------------------------------------------------------------

def parse_point(text):
    fields = {}
    for part in text.split("\x01"):
        if not part:
            continue
        if "\x02" not in part:
            raise ReportError("field without value: %r" % part)
        key, value = part.split("\x02", 1)
        fields[key] = value
    return fields


def read_database(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            if not line.startswith("C '") or "' " not in line:
                raise ReportError("%s:%d: unparsed line" % (path, number))
            key, count = line[3:].rsplit("' ", 1)
            try:
                hits = int(count)
            except ValueError:
                raise ReportError("%s:%d: count %r" % (path, number, count))
            points.append((parse_point(key), hits))
    if not points:
        raise ReportError("%s holds no coverage points" % path)
    return points


def source_lines(fields):
    """Lines that a line point stands for, from its S field."""
    spans = fields.get("S", fields.get("l", ""))
    lines = set()
    for span in spans.split(","):
        if not span:
            continue
        if "-" in span:
            first, last = span.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(span))
    return lines


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------

def read_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            columns = line.split("\t")
            if len(columns) != 2 or not columns[0].strip() or not columns[1].strip():
                raise ReportError("%s:%d: needs a path pattern and a reason" % (path, number))
            rules.append((columns[0].strip(), columns[1].strip()))
    return rules


# -----------------------------------------------------------------------------
# Test plan
# -----------------------------------------------------------------------------

def read_plan_checkers(path, title):
    """Checkers named in the first column of the table under the title."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    try:
        start = lines.index(title)
    except ValueError:
        raise ReportError("%s: no section %r" % (path, title))
    rules = 0
    checkers = []
    for line in lines[start + 1:]:
        if re.match(r"^=+( +=+)*$", line):
            rules += 1
            if rules == 3:
                break
            continue
        if rules == 2:
            match = re.match(r"^``(pav_\w+_chk)``", line)
            if match:
                checkers.append(match.group(1))
            elif line.strip() and not line.startswith(" "):
                raise ReportError("%s: unparsed row %r under %r" % (path, line, title))
    if rules < 3 or not checkers:
        raise ReportError("%s: no checker table under %r" % (path, title))
    return checkers


def relative(path, root):
    path = os.path.normpath(path)
    if os.path.isabs(path):
        path = os.path.relpath(path, root)
    return path


def unit_of(path):
    parts = path.split(os.sep)
    return parts[1] if len(parts) > 2 else "pkg"


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def regions(lines):
    """Runs of uncovered lines, gaps of blank or uninstrumented lines allowed."""
    runs = []
    for line in sorted(lines):
        if runs and line - runs[-1][1] <= 3:
            runs[-1][1] = line
            runs[-1][2] += 1
        else:
            runs.append([line, line, 1])
    return runs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("database")
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--plan-section", default="4.3 Cover points")
    parser.add_argument("--minimum", type=float, required=True)
    parser.add_argument("--root", default=os.getcwd())
    parser.add_argument("--regions", type=int, default=3)
    options = parser.parse_args()

    try:
        points = read_database(options.database)
        rules = read_exclusions(options.exclude)
        plan_checkers = read_plan_checkers(options.plan, options.plan_section)
    except (OSError, ReportError) as error:
        print("FAIL coverage: %s" % error)
        return 1

    # Points of one source place are merged over instances and builds
    line_hits = defaultdict(int)
    branch_hits = defaultdict(int)
    cover_hits = defaultdict(int)
    excluded = defaultdict(int)
    for fields, hits in points:
        kind = fields.get("t", "")
        path = relative(fields.get("f", ""), options.root)
        if kind in ("user", "covergroup"):
            if path.startswith("rtl" + os.sep) or path.startswith("dv" + os.sep):
                label = fields.get("o", "")
                if kind == "covergroup":
                    label = fields.get("h", "") or fields.get("bin", "")
                cover_hits[(path, int(fields.get("l", 0)), label)] += hits
            continue
        if kind not in ("line", "branch"):
            continue
        rule = next((rule for rule in rules if fnmatch.fnmatch(path, rule[0])), None)
        if rule is not None:
            excluded[rule[0]] += 1
            continue
        if not path.startswith("rtl" + os.sep):
            continue
        place = (path, int(fields.get("l", 0)), fields.get("n", ""), fields.get("o", ""))
        if kind == "line":
            for line in source_lines(fields):
                line_hits[(path, line)] += hits
        else:
            branch_hits[place] += hits

    if not line_hits or not branch_hits:
        print("FAIL coverage: no line or branch points of rtl/ in %s" % options.database)
        return 1

    units = sorted({unit_of(path) for path, _ in line_hits})
    failed = []

    print("Coverage report")
    print("===============")
    print()
    print("Database: %s" % options.database)
    print()

    print("Exclusions")
    print("----------")
    print()
    print("%-36s %8s  %s" % ("Pattern", "Points", "Reason"))
    for pattern, reason in rules:
        print("%-36s %8d  %s" % (pattern, excluded[pattern], reason))
    print()

    print("Lines and branches")
    print("------------------")
    print()
    print("%-8s %8s %8s %8s %8s %8s %8s" % ("Unit", "Lines", "Hit", "Line %", "Branches",
                                             "Hit", "Branch %"))
    totals = [0, 0, 0, 0]
    for unit in units:
        lines = [hits for (path, _), hits in line_hits.items() if unit_of(path) == unit]
        branches = [hits for (path, *_), hits in branch_hits.items() if unit_of(path) == unit]
        row = [len(lines), sum(1 for hits in lines if hits), len(branches),
               sum(1 for hits in branches if hits)]
        totals = [total + value for total, value in zip(totals, row)]
        print("%-8s %8d %8d %7.1f%% %8d %8d %7.1f%%" % (
            unit, row[0], row[1], percent(row[1], row[0]), row[2], row[3],
            percent(row[3], row[2])))
    line_percent = percent(totals[1], totals[0])
    branch_percent = percent(totals[3], totals[2])
    print("%-8s %8d %8d %7.1f%% %8d %8d %7.1f%%" % (
        "total", totals[0], totals[1], line_percent, totals[2], totals[3], branch_percent))
    print()
    print("Minimum: %.0f%% of lines and of branches" % options.minimum)
    if line_percent < options.minimum:
        failed.append("lines %.1f%%" % line_percent)
    if branch_percent < options.minimum:
        failed.append("branches %.1f%%" % branch_percent)
    print()

    print("Cover points")
    print("------------")
    print()
    if not cover_hits:
        failed.append("no cover points")
    for (path, line, label), hits in sorted(cover_hits.items()):
        print("%-44s %-40s %10d%s" % ("%s:%d" % (path, line), label, hits,
                                      "" if hits else "  never hit"))
        if not hits:
            failed.append("%s never hit" % label)
    print()

    # Checkers of the test plan against those of the database
    found = defaultdict(lambda: [0, 0])
    for (path, _, _), hits in cover_hits.items():
        checker = os.path.splitext(os.path.basename(path))[0]
        found[checker][0] += 1
        found[checker][1] += 1 if hits else 0
    print("%-24s %8s %8s  %s" % ("Checker of the plan", "Points", "Hit", "Result"))
    for checker in plan_checkers:
        points, hit = found.get(checker, [0, 0])
        result = "pass" if points and points == hit else "fail"
        print("%-24s %8d %8d  %s" % (checker, points, hit, result))
        if not points:
            failed.append("%s of the test plan has no cover point in the database" % checker)
    for checker in sorted(set(found) - set(plan_checkers)):
        if checker.endswith("_chk"):
            failed.append("%s has cover points but is not in the test plan" % checker)
    print()

    print("Largest uncovered regions")
    print("-------------------------")
    print()
    for unit in units:
        missed = defaultdict(set)
        for (path, line), hits in line_hits.items():
            if unit_of(path) == unit and not hits:
                missed[path].add(line)
        runs = [(count, path, first, last) for path, lines in missed.items()
                for first, last, count in regions(lines)]
        runs.sort(key=lambda run: (-run[0], run[1], run[2]))
        for count, path, first, last in runs[:options.regions]:
            print("%-8s %s:%d-%d (%d lines)" % (unit, path, first, last, count))
    print()

    if failed:
        print("FAIL coverage: %s" % ", ".join(failed))
        return 1
    print("PASS coverage (lines %.1f%%, branches %.1f%%, %d cover points of %d checkers)" % (
        line_percent, branch_percent, len(cover_hits), len(plan_checkers)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
