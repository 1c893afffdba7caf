#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
# every block is signed off at both corners: setup and hold are judged at each
CORNERS = ("WC", "BC")

SIGNOFF_KEYS = {
    "setup_worst_slack": 2,
    "setup_total_negative_slack": 2,
    "hold_worst_slack": 2,
    "hold_total_negative_slack": 2,
    "cells": 1,
    "macros": 1,
    "cell_area": 1,
    "core_area": 1,
    "utilization": 1,
    "signal_nets": 1,
    "unrouted_nets": 1,
}
ROUTER_VIOLATIONS = re.compile(r"^\[INFO DRT-0199\]\s+Number of violations = (\d+)\.?\s*$")


class ReportError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if words[0] not in SIGNOFF_KEYS or len(words) != SIGNOFF_KEYS[words[0]] + 1:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        try:
            value = float(words[-1])
        except ValueError:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'") from None
        key = words[0] if len(words) == 2 else (words[0], words[1])
        figures[key] = value
    for key, fields in SIGNOFF_KEYS.items():
        wanted = [(key, corner) for corner in CORNERS] if fields == 2 else [key]
        for item in wanted:
            if item not in figures:
                raise ReportError(f"{path}: no line for {item}")
    return figures


def read_router_violations(path):
    if not path.is_file():
        raise ReportError(f"missing log {path}")
    counts = []
    for line in path.read_text(errors="replace").splitlines():
        if "Number of violations" in line:
            match = ROUTER_VIOLATIONS.match(line.strip())
            if not match:
                raise ReportError(f"{path}: cannot parse '{line.strip()}'")
            counts.append(int(match.group(1)))
    if not counts:
        raise ReportError(f"{path}: no violation count from the router")
    return counts[-1]


def read_run_time(work):
    try:
        start = int((work / "start_time").read_text())
        end = int((work / "end_time").read_text())
    except (OSError, ValueError) as error:
        raise ReportError(f"{work}: no run time ({error})") from None
    return end - start


def summarize(work):
    block = work.name
    reports = work / "reports" / PLATFORM / block / "base"
    logs = work / "logs" / PLATFORM / block / "base"
    figures = read_signoff(reports / "signoff.rpt")
    figures["drc"] = read_router_violations(logs / "5_2_route.log")
    figures["seconds"] = read_run_time(work)
    misses = []
    for check in ("setup", "hold"):
        for corner in CORNERS:
            if figures[(f"{check}_worst_slack", corner)] < 0:
                misses.append(f"{check} {corner}")
    if figures["drc"] > 0:
        misses.append("drc")
    if figures["unrouted_nets"] > 0:
        misses.append("unrouted")
    return block, figures, misses


def main():
    parser = argparse.ArgumentParser(description="figures of the layout runs")
    parser.add_argument("work", nargs="+", type=Path, help="flow work folder of a block")
    args = parser.parse_args()

    header = (("block",) + tuple(f"setup {corner}" for corner in CORNERS)
              + tuple(f"hold {corner}" for corner in CORNERS)
              + ("cells", "macros", "area um2", "core um2", "util %", "drc", "unrouted", "min",
                 "result"))
    rows = []
    failed = False
    for work in args.work:
        try:
            block, figures, misses = summarize(work)
        except ReportError as error:
            print(f"pnr: {error}", file=sys.stderr)
            rows.append((work.name,) + ("-",) * (len(header) - 2) + ("no report",))
            failed = True
            continue
        failed = failed or bool(misses)
        rows.append((
            block,
            *(f"{figures[(f'{check}_worst_slack', corner)]:.2f}"
              for check in ("setup", "hold") for corner in CORNERS),
            f"{figures['cells']:.0f}",
            f"{figures['macros']:.0f}",
            f"{figures['cell_area']:.0f}",
            f"{figures['core_area']:.0f}",
            f"{figures['utilization']:.1f}",
            f"{figures['drc']}",
            f"{figures['unrouted_nets']:.0f}",
            f"{figures['seconds'] / 60:.1f}",
            "met" if not misses else "missed " + ",".join(misses),
        ))

    widths = [max(len(row[i]) for row in rows + [header]) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)))
    print("worst slacks in ps at each corner; a block fails on a negative setup or hold slack at "
          "either corner, a router violation, an unrouted net or a missing report")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
