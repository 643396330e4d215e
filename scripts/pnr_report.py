#!/usr/bin/env python3
# ============================================================================
# pnr_report.py
# Layout results of each unit from the flow's reports
# ============================================================================

import json
import os
import re
import sys

CORNERS = ("WC", "BC")

SLACK_LINE = re.compile(r"corner (\S+)\s+setup\s+(\S+)\s+hold\s+(\S+)$")
UNROUTED_LINE = re.compile(r"unrouted (\d+)$")
DRC_START = re.compile(r"violation type: ")
DRC_DETAIL = re.compile(r"\s+(srcs:|bbox = |congestion information:|\S+ info:)")


class ReportError(Exception):
    pass


def read_lines(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path) as handle:
        return [line.rstrip("\n") for line in handle]


# ============================================================================
# Readers
# ============================================================================


def read_metrics(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path) as handle:
        metrics = json.load(handle)
    values = {}
    for key in ("finish__design__instance__count__stdcell", "finish__design__instance__area__stdcell",
                "finish__design__instance__count__macros"):
        if key not in metrics:
            raise ReportError(f"{path} has no {key}")
        values[key] = metrics[key]
    taps = metrics.get("finish__design__instance__count__class:tap_cell", 0)
    return {
        "cells": int(values["finish__design__instance__count__stdcell"]) - int(taps),
        "area": float(values["finish__design__instance__area__stdcell"]),
        "macros": int(values["finish__design__instance__count__macros"]),
    }


def read_corners(path):
    sections = {}
    current = None
    for line in read_lines(path):
        if line.startswith("==== "):
            current = line[5:]
            sections[current] = []
        elif line.strip():
            if current is None:
                raise ReportError(f"{path}: line outside a section: {line}")
            sections[current].append(line)
    for name in ("slack", "routing", "constraint gaps", "end"):
        if name not in sections:
            raise ReportError(f"{path} has no section '{name}'")

    slack = {}
    for line in sections["slack"]:
        match = SLACK_LINE.match(line)
        if not match:
            raise ReportError(f"{path}: unparsed line: {line}")
        slack[match.group(1)] = (float(match.group(2)), float(match.group(3)))
    for corner in CORNERS:
        if corner not in slack:
            raise ReportError(f"{path} has no slack of corner {corner}")

    unrouted = None
    for line in sections["routing"]:
        match = UNROUTED_LINE.match(line)
        if not match:
            raise ReportError(f"{path}: unparsed line: {line}")
        unrouted = int(match.group(1))
    if unrouted is None:
        raise ReportError(f"{path} gives no count of unrouted nets")

    return slack, unrouted, sections["constraint gaps"]


def read_drc(path):
    count = 0
    for line in read_lines(path):
        if not line.strip():
            continue
        if DRC_START.match(line):
            count += 1
        elif not DRC_DETAIL.match(line):
            raise ReportError(f"{path}: unparsed line: {line}")
    return count


def read_unit(work):
    unit = os.path.basename(os.path.dirname(os.path.normpath(work)))
    base = os.path.join("asap7", unit, "base")
    row = {"unit": unit}
    row.update(read_metrics(os.path.join(work, "logs", base, "6_report.json")))
    slack, unrouted, gaps = read_corners(os.path.join(work, "reports", base, "6_corners.rpt"))
    row["slack"] = slack
    row["unrouted"] = unrouted
    row["gaps"] = gaps
    row["drc"] = read_drc(os.path.join(work, "reports", base, "5_route_drc.rpt"))
    if not os.path.isfile(os.path.join(work, "results", base, "6_final.v")):
        raise ReportError(f"no routed netlist of {unit}")

    faults = []
    for corner in CORNERS:
        setup, hold = slack[corner]
        if setup < 0:
            faults.append(f"setup {corner}")
        if hold < 0:
            faults.append(f"hold {corner}")
    if row["drc"]:
        faults.append("DRC")
    if unrouted:
        faults.append("unrouted")
    if gaps:
        faults.append("constraint gaps")
    row["faults"] = faults
    return row


# ============================================================================
# Table
# ============================================================================


def main():
    if len(sys.argv) < 2:
        print("usage: pnr_report.py FLOWDIR...", file=sys.stderr)
        return 2

    header = ["Unit", "Cells", "Macros", "Area (um2)"]
    for corner in CORNERS:
        header += [f"Setup {corner} (ps)", f"Hold {corner} (ps)"]
    header += ["DRC", "Unrouted", "Result"]
    print("| " + " | ".join(header) + " |")
    print("|" + "---|" * len(header))

    status = 0
    for work in sys.argv[1:]:
        unit = os.path.basename(os.path.dirname(os.path.normpath(work)))
        try:
            row = read_unit(work)
        except (ReportError, ValueError, json.JSONDecodeError) as error:
            print(f"| {unit} |" + " |" * (len(header) - 2) + " no result |")
            print(f"error: {error}", file=sys.stderr)
            status = 1
            continue
        cells = [row["unit"], f"{row['cells']:,}", str(row["macros"]), f"{row['area']:,.0f}"]
        for corner in CORNERS:
            setup, hold = row["slack"][corner]
            cells += [f"{setup:+.0f}", f"{hold:+.0f}"]
        result = "met" if not row["faults"] else "missed: " + ", ".join(row["faults"])
        cells += [str(row["drc"]), str(row["unrouted"]), result]
        print("| " + " | ".join(cells) + " |")
        for gap in row["gaps"]:
            print(f"error: {unit}: {gap}", file=sys.stderr)
        if row["faults"]:
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
