#!/usr/bin/env python3
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

RESULT_LINES = {
    "cells": re.compile(r"^cells (\d+)$"),
    "registers": re.compile(r"^registers (\d+)$"),
    "area": re.compile(r"^area ([0-9.]+)$"),
    "worst_slack": re.compile(r"^worst slack (-?[0-9.]+|none)$"),
    "total_negative_slack": re.compile(r"^total negative slack (-?[0-9.]+)$"),
    "cpu": re.compile(r"^cpu ([0-9.]+) s$"),
    "peak_memory": re.compile(r"^peak memory (\d+) MB$"),
}
GENERATED = re.compile(r"^#? ?generated-by: .*$")
RESULT_CAVEAT = re.compile(r"^slacks are by ideal clocks and wires by fan-out alone, .*$")

CELLS_MODULE = re.compile(r"^=== (\S+) ===$")
CELLS_PORTS = re.compile(r"^(\d+)\s+- (ports|port bits)$")
CELLS_TOTAL = re.compile(r"^(\d+)\s+([0-9.]+) cells$")
CELLS_ROW = re.compile(r"^(\d+)\s+([0-9.]+)\s+(\S+)$")
CELLS_CHIP = re.compile(r"^Chip area for module '\\?(\S+)': ([0-9.]+)$")
CELLS_SEQUENTIAL = re.compile(r"^of which used for sequential elements: ([0-9.]+) \(([0-9.]+)%\)$")

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$")
NO_ENDPOINT = "no path is found"
MACRO_CELL = re.compile(r"^(fake\w+)$")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing file {path}")
    return path.read_text().splitlines()


def read_results(path):
    figures = {}
    for number, line in enumerate(read_lines(path), 1):
        line = line.strip()
        if not line or GENERATED.match(line) or RESULT_CAVEAT.match(line):
            continue
        for key, pattern in RESULT_LINES.items():
            match = pattern.match(line)
            if match:
                figures[key] = match.group(1)
                break
        else:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    missing = [key for key in RESULT_LINES if key not in figures]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return figures


def read_cells(path, top):
    rows = {}
    module = None
    total = None
    for number, line in enumerate(read_lines(path), 1):
        line = line.strip()
        if not line or GENERATED.match(line):
            continue
        match = CELLS_MODULE.match(line)
        if match:
            module = match.group(1)
            continue
        if CELLS_PORTS.match(line) or CELLS_CHIP.match(line) or CELLS_SEQUENTIAL.match(line):
            continue
        match = CELLS_TOTAL.match(line)
        if match:
            if module == top:
                total = (int(match.group(1)), float(match.group(2)))
            continue
        match = CELLS_ROW.match(line)
        if match:
            if module == top:
                rows[match.group(3)] = (int(match.group(1)), float(match.group(2)))
            continue
        raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    if total is None:
        raise ReportError(f"{path}: no cell total for {top}")
    return total, rows


def unit_of(name):
    if "." not in name and "/" not in name:
        return "ports"
    return re.split(r"[./]", name, maxsplit=1)[0]


def read_endpoints(path):
    endpoints = []
    lines = [line.strip() for line in read_lines(path)]
    if [line for line in lines if line and not GENERATED.match(line)] == [NO_ENDPOINT]:
        return endpoints
    for number, line in enumerate(lines, 1):
        if not line or GENERATED.match(line):
            continue
        match = ENDPOINT.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        endpoints.append((match.group(1), float(match.group(2)), match.group(3)))
    return endpoints


def report(args):
    out = Path(args.out)
    results = read_results(out / "results.txt")
    (cells, area), rows = read_cells(out / "cells.txt", args.top)
    endpoints = read_endpoints(out / "endpoints.txt")
    if results["worst_slack"] == "none":
        raise ReportError("no path of the design was timed")

    boxes = {}
    for item in args.box:
        name, _, folder = item.partition("=")
        if not folder:
            raise ReportError(f"--box {item}: give NAME=FOLDER")
        box_results = read_results(Path(folder) / "results.txt")
        count = rows.get(name, (0, 0.0))[0]
        if count == 0:
            raise ReportError(f"black box {name} is not among the cells of {args.top}")
        boxes[name] = (count, box_results)

    lines = [f"synthesis of {args.top}", ""]
    lines.append("cells and area")
    box_cells = sum(count for count, _ in boxes.values())
    lines.append(f"  cells outside the black boxes  {cells - box_cells}")
    lines.append(f"  area outside the black boxes   {area - sum(rows[name][1] for name in boxes):.1f} um^2")
    whole_cells = cells - box_cells
    whole_area = area
    for name, (count, box) in boxes.items():
        lines.append(
            f"  {name}  {count} instances of {box['cells']} cells and {float(box['area']):.1f} um^2, "
            f"worst slack {box['worst_slack']} ps in its own run"
        )
        whole_cells += count * int(box["cells"])
    lines.append(f"  cells with the black boxes     {whole_cells}")
    lines.append(f"  area with the black boxes      {whole_area:.1f} um^2")
    lines.append(f"  registers outside the boxes    {results['registers']}")
    lines.append("")

    lines.append("macros")
    macros = {cell: figures for cell, figures in rows.items() if MACRO_CELL.match(cell)}
    if not macros:
        raise ReportError(f"no register-file macro among the cells of {args.top}")
    for cell, (count, cell_area) in sorted(macros.items()):
        lines.append(f"  {cell}  {count}, {cell_area:.1f} um^2")
    lines.append("")

    lines.append("timing")
    lines.append(f"  worst setup slack       {results['worst_slack']} ps")
    lines.append(f"  total negative slack    {results['total_negative_slack']} ps")
    negative = [endpoint for endpoint in endpoints if endpoint[1] < 0]
    lines.append(f"  endpoints listed        {len(endpoints)} within {args.slack} ps, {len(negative)} negative")
    lines.append("")

    lines.append(f"endpoints within {args.slack} ps by unit")
    if not endpoints:
        lines.append("  none")
    by_unit = defaultdict(list)
    for endpoint in endpoints:
        by_unit[unit_of(endpoint[0])].append(endpoint)
    for unit, members in sorted(by_unit.items(), key=lambda item: min(e[1] for e in item[1])):
        worst = min(members, key=lambda endpoint: endpoint[1])
        count_negative = sum(1 for endpoint in members if endpoint[1] < 0)
        starts = defaultdict(int)
        for endpoint in members:
            starts[unit_of(endpoint[2])] += 1
        start_text = ", ".join(f"{start} {count}" for start, count in sorted(starts.items()))
        lines.append(
            f"  {unit}: {len(members)} endpoints, {count_negative} negative, worst {worst[1]:.1f} ps"
        )
        lines.append(f"    worst to   {worst[0]}")
        lines.append(f"    worst from {worst[2]}")
        lines.append(f"    starts by unit: {start_text}")
    lines.append("")
    lines.append(f"run: {results['cpu']} s of processor time, peak memory {results['peak_memory']} MB")
    print("\n".join(lines))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--box", action="append", default=[])
    parser.add_argument("--slack", default="the listed")
    args = parser.parse_args()
    try:
        report(args)
    except ReportError as error:
        print(f"synth_report: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
