#!/usr/bin/env python3
# ============================================================================
# zf_coverage.py
# Line and branch figures per unit from merged counts
# ============================================================================
"""Reads the merged coverage counts that Verilator wrote and prints the line
and branch figures of the shipped RTL per unit, and the bins of the cover
groups. A unit is the synthesis unit (syn/units.txt) whose instance holds
the point, so the unit and top-level runs add up. Lines and branches of one
source line count once, however many instances or runs reach them. Ends with
PASS coverage, or with FAIL coverage and exit 1 when a unit or the whole RTL
is below the goal in lines or branches, a bin of the plan is missing or not
hit, the counts hold a bin that the plan does not list, a unit has no points,
or a file or a line of the counts cannot be read."""

import argparse
import collections
import re
import sys

GOAL = 90.0
RECORD = re.compile(r"^C '(.*)' (\d+)$")
BRANCH_ARMS = {"if", "else", "elsif", "case"}


# ============================================================================
# Counts
# ============================================================================

def read_points(path):
    """Yields (fields, count) for every point of a counts file."""
    try:
        handle = open(path, encoding="utf-8")
    except OSError as error:
        sys.exit(f"error: cannot read {path}: {error.strerror}")
    with handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = RECORD.match(line)
            if not match:
                sys.exit(f"error: {path}:{number}: unreadable coverage line")
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                key, separator, value = item.partition("\x02")
                if not separator:
                    sys.exit(f"error: {path}:{number}: field without a value")
                fields[key] = value
            for key in ("t", "f", "l", "page"):
                if key not in fields:
                    sys.exit(f"error: {path}:{number}: point without '{key}'")
            yield fields, int(match.group(2))


def span_lines(fields):
    """Source lines of a point, from its span field (2,6 or 2-4)."""
    lines = []
    for part in fields.get("S", fields["l"]).split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


# ============================================================================
# Units
# ============================================================================

def read_names(path, columns):
    """First words of the lines of a list that have at least the given
    number of columns, comments left out."""
    names = []
    try:
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                words = line.split()
                if len(words) >= columns and not words[0].startswith("#"):
                    names.append(words[0])
    except OSError as error:
        sys.exit(f"error: cannot read {path}: {error.strerror}")
    if not names:
        sys.exit(f"error: {path} names nothing")
    return names


def unit_of(hierarchy, modules, units, top):
    """The first instance on the path whose module is a unit; the top
    itself when none below it is."""
    parts = hierarchy.split(".")
    found = None
    for depth in range(1, len(parts) + 1):
        module = modules.get(".".join(parts[:depth]))
        if module in units and module != top:
            return module
        if module == top:
            found = top
    return found


# ============================================================================
# Report
# ============================================================================

def ranges(numbers):
    """2, 3, 4, 7 as "2-4, 7"."""
    spans = []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ", ".join(str(a) if a == b else f"{a}-{b}" for a, b in spans)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figure_row(name, counts, failures):
    """Prints one row of the figures and records it when it is below the
    goal. counts holds the lines, lines hit, branches and branches hit."""
    line_total, line_hit, branch_total, branch_hit = counts
    line_pct = percent(line_hit, line_total)
    branch_pct = percent(branch_hit, branch_total)
    mark = "met" if min(line_pct, branch_pct) >= GOAL else "below"
    if mark == "below":
        failures.append(f"{name} below the goal ({line_pct:.1f}% of lines, "
                        f"{branch_pct:.1f}% of branches)")
    print(f"{name:<14}{line_total:>8}{line_hit:>8}{line_pct:>8.1f}%{branch_total:>10}"
          f"{branch_hit:>8}{branch_pct:>9.1f}%  {mark}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", required=True, help="syn/units.txt")
    parser.add_argument("--bins", required=True, help="dv/coverage/plan_bins.txt")
    parser.add_argument("--top", default="zf_top")
    parser.add_argument("--rtl", default="rtl/", help="path prefix of the shipped RTL")
    parser.add_argument("--runs", type=int, required=True, help="runs merged into the counts")
    parser.add_argument("counts", help="merged coverage counts")
    args = parser.parse_args()

    units = read_names(args.units, 3)
    plan_bins = set(read_names(args.bins, 1))
    points = list(read_points(args.counts))
    if not points:
        sys.exit(f"error: {args.counts} holds no points")

    modules = {}
    for fields, _ in points:
        kind, _, module = fields["page"].partition("/")
        if kind in ("v_line", "v_branch") and "h" in fields:
            modules.setdefault(fields["h"], module)

    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    bins = collections.defaultdict(int)
    for fields, count in points:
        kind = fields["t"]
        if kind == "covergroup":
            bins[fields.get("h", fields["page"])] += count
            continue
        if kind not in ("line", "branch"):
            sys.exit(f"error: point of unknown type '{kind}' in {args.counts}")
        source = re.sub(r"^.*?(?=" + re.escape(args.rtl) + ")", "", fields["f"])
        if not source.startswith(args.rtl):
            continue
        unit = unit_of(fields.get("h", ""), modules, units, args.top)
        if unit is None:
            continue
        for line in span_lines(fields):
            lines[(unit, source, line)] = max(lines[(unit, source, line)], count)
        if kind == "branch" or fields.get("o") in BRANCH_ARMS:
            key = (unit, source, fields["l"], fields.get("n", ""), fields.get("o", ""))
            branches[key] += count

    # Per unit
    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (unit, _, _), count in lines.items():
        table[unit][0] += 1
        table[unit][1] += count > 0
    for (unit, *_), count in branches.items():
        table[unit][2] += 1
        table[unit][3] += count > 0

    print(f"Line and branch coverage of {args.rtl} over {args.runs} runs (goal {GOAL:.0f}%)")
    print()
    print(f"{'Unit':<14}{'Lines':>8}{'Hit':>8}{'Line %':>9}{'Branches':>10}{'Hit':>8}{'Branch %':>10}  Goal")
    failures = []
    distinct_lines = {}
    distinct_branches = {}
    for unit in units:
        if unit not in table:
            print(f"error: no coverage points for unit {unit}")
            failures.append(f"unit {unit} has no coverage points")
            continue
        figure_row(unit, table[unit], failures)
    for (_, source, line), count in lines.items():
        distinct_lines[(source, line)] = max(distinct_lines.get((source, line), 0), count)
    for (_, *key), count in branches.items():
        distinct_branches[tuple(key)] = distinct_branches.get(tuple(key), 0) + count
    total = [len(distinct_lines), sum(c > 0 for c in distinct_lines.values()),
             len(distinct_branches), sum(c > 0 for c in distinct_branches.values())]
    figure_row("All RTL", total, failures)

    # Points not reached
    print()
    print("Lines and branches not reached")
    print()
    missed = collections.defaultdict(lambda: ([], []))
    for (unit, source, line), count in lines.items():
        if count == 0:
            missed[(unit, source)][0].append(int(line))
    for (unit, source, line, _, arm), count in branches.items():
        if count == 0:
            missed[(unit, source)][1].append(f"{line} {arm}")
    for unit in units:
        for (owner, source), (numbers, arms) in sorted(missed.items()):
            if owner != unit:
                continue
            print(f"{unit:<14}{source}")
            if numbers:
                print(f"{'':<14}  lines {ranges(sorted(numbers))}")
            if arms:
                print(f"{'':<14}  branches {', '.join(sorted(arms, key=lambda arm: int(arm.split()[0])))}")

    # Cover groups
    print()
    print("Cover group bins")
    print()
    if not bins:
        print("error: no cover group bins in the counts")
        failures.append("no cover group bins in the counts")
    for name in sorted(set(bins) | set(plan_bins)):
        if name not in bins:
            print(f"{name:<60}{'':>12}  missing")
            failures.append(f"bin {name} of the plan is missing from the counts")
            continue
        note = "" if bins[name] else "  not hit"
        if name not in plan_bins:
            note += "  not in the plan"
            failures.append(f"bin {name} is not listed in {args.bins}")
        print(f"{name:<60}{bins[name]:>12}{note}")
        if not bins[name]:
            failures.append(f"bin {name} not hit")
    print()
    print(f"bins hit: {sum(c > 0 for c in bins.values())} of {len(bins)}")

    # Verdict
    print()
    for failure in failures:
        print(f"error: {failure}")
    print("FAIL coverage" if failures else "PASS coverage")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
