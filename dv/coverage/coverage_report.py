#!/usr/bin/env python3

import argparse
import fnmatch
import os
import re
import shlex
import subprocess
import sys
from pathlib import Path

COVER_LINE = re.compile(r"^cover (\w+) (\w+) (\d+)\s*$", re.MULTILINE)
INFO_LINE = re.compile(r"^cover_info (\w+) (\d+)\s*$", re.MULTILINE)
PLAN_POINT = re.compile(r"^\s*\* - ``(\w+)``")
# Verilator writes a character of a label that it reserves, such as the second of two
# underscores, as __0 and its hex code
ESCAPED = re.compile(r"__0([0-9A-Fa-f]{2})")
RANGE = re.compile(r"^(\d+)(?:-(\d+))?$")
REGION = re.compile(r"^/(.*)/\.\./(.*)/$")
PATTERN = re.compile(r"^/(.*)/$")


def parse_args():
    parser = argparse.ArgumentParser(
        description="Merge the coverage data of the top-level cases and check it against the limits "
                    "and the cover points of the test plan.")
    parser.add_argument("--out", required=True, help="folder of the coverage run")
    parser.add_argument("--cases", nargs="*", default=[], help="top-level cases in OUT/cases")
    parser.add_argument("--data", nargs="*", default=[], help="more coverage data files, of unit benches")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--known-misses", help="cover point bins known to be missed, with reasons")
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--files", nargs="*", default=[],
                        help="RTL files counted against the limits (every file under --rtl when none)")
    parser.add_argument("--skip", nargs="*", default=[], help="RTL files left out of the report")
    parser.add_argument("--shared", nargs="*", default=[],
                        help="RTL files shown apart, without a limit")
    parser.add_argument("--cover-source", choices=("log", "data"), default="log",
                        help="cover point counts from the simulation logs, or from the cover "
                             "properties in the coverage data, labelled POINT__BIN")
    parser.add_argument("--min-line", type=float, default=90.0)
    parser.add_argument("--min-branch", type=float, default=90.0)
    parser.add_argument("--tool", default=os.environ.get("VERILATOR_COVERAGE", "verilator_coverage"))
    return parser.parse_args()


def run(command):
    done = subprocess.run(command, capture_output=True, text=True)
    if done.returncode != 0:
        raise RuntimeError(f"{' '.join(map(shlex.quote, command))} failed:\n{done.stdout}{done.stderr}")
    return done.stdout


# coverage points of the merged data file

DECISION_KINDS = {"case", "elsif", "if", "else"}


def read_points(path, root):
    """Points merged over instances and builds, keyed by file, line, column, type and kind."""
    points = {}
    for number, line in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if not match:
            raise RuntimeError(f"{path}:{number}: unparsed line")
        fields = dict(re.findall("\x01([^\x02]+)\x02([^\x01]*)", match.group(1)))
        if not all(k in fields for k in ("f", "l", "t")):
            raise RuntimeError(f"{path}:{number}: point without file, line or type")
        name = os.path.relpath(os.path.abspath(fields["f"]), root)
        key = (name, int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""))
        lines = set()
        for span in filter(None, fields.get("S", "").split(",")):
            first, _, last = span.partition("-")
            lines.update(range(int(first), int(last or first) + 1))
        entry = points.setdefault(key, {"count": 0, "lines": set()})
        entry["count"] += int(match.group(2))
        entry["lines"] |= lines
    return points


# exclusions: file glob, selector, reason

def read_exclusions(path):
    rules = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 2)
        if len(parts) < 3 or not parts[2].strip():
            raise RuntimeError(f"{path}:{number}: an exclusion needs a file, a selector and a reason")
        glob, selector, reason = parts
        if not (RANGE.match(selector) or REGION.match(selector) or PATTERN.match(selector)):
            raise RuntimeError(f"{path}:{number}: unknown selector {selector}")
        rules.append({"where": f"{path}:{number}", "glob": glob, "selector": selector,
                      "reason": reason, "lines": 0, "points": 0, "hit": 0})
    return rules


def excluded_lines(rule, source):
    """Line numbers of one source file that a rule removes."""
    selector = rule["selector"]
    match = RANGE.match(selector)
    if match:
        first = int(match.group(1))
        last = int(match.group(2) or first)
        return set(range(first, last + 1))
    match = REGION.match(selector)
    if match:
        start, end = re.compile(match.group(1)), re.compile(match.group(2))
        lines = set()
        inside = False
        for number, text in enumerate(source, 1):
            if not inside and start.search(text):
                inside = True
            if inside:
                lines.add(number)
                if end.search(text) and not start.search(text):
                    inside = False
        return lines
    pattern = re.compile(PATTERN.match(selector).group(1))
    return {number for number, text in enumerate(source, 1) if pattern.search(text)}


def ranges(numbers):
    numbers = sorted(numbers)
    spans = []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in spans)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def select(names, globs):
    return [n for n in names if any(fnmatch.fnmatch(n, g) for g in globs)]


def code_coverage(args, points, report_dir):
    rules = read_exclusions(args.exclusions)
    all_files = sorted(str(p) for p in Path(args.rtl).rglob("*.sv"))
    reported = [n for n in all_files if n not in select(all_files, args.skip)]
    counted = select(reported, args.files) if args.files else reported
    shared = [n for n in select(reported, args.shared) if n not in counted]
    rtl_files = counted + shared
    problems = []
    for glob in args.files + args.shared:
        if not select(all_files, [glob]):
            problems.append(f"file pattern {glob} names no RTL source")
    by_file = {}
    for key, entry in points.items():
        if key[3] in ("line", "branch"):
            by_file.setdefault(key[0], []).append((key, entry))
    rows = []
    uncovered = []
    totals = [0, 0, 0, 0]
    shared_totals = [0, 0, 0, 0]

    for name in rtl_files:
        source = Path(name).read_text().splitlines()
        removed = set()
        rule_lines = []
        for rule in rules:
            if fnmatch.fnmatch(name, rule["glob"]):
                lines = excluded_lines(rule, source)
                rule["lines"] += len(lines)
                rule_lines.append((rule, lines))
                removed |= lines

        # a line is covered when every block that contains it ran
        line_counts = {}
        branches = []
        dropped = set()
        for (_, line, column, kind, comment), entry in by_file.get(name, []):
            for rule, lines in rule_lines:
                if line in lines:
                    rule["points"] += 1
                    rule["hit"] += entry["count"] > 0
            for number in entry["lines"]:
                if number in removed:
                    dropped.add(number)
                else:
                    line_counts.setdefault(number, []).append(entry["count"])
            if kind == "branch" or comment in DECISION_KINDS:
                if line in removed:
                    dropped.add(line)
                else:
                    branches.append((line, column, comment, entry["count"]))
        missed_lines = [n for n, counts in line_counts.items() if min(counts) == 0]
        missed_branches = sorted((b[0], b[2]) for b in branches if b[3] == 0)
        line_hit = len(line_counts) - len(missed_lines)
        branch_hit = len(branches) - len(missed_branches)
        rows.append((name, line_hit, len(line_counts), branch_hit, len(branches), len(dropped)))
        sums = shared_totals if name in shared else totals
        sums[0] += line_hit
        sums[1] += len(line_counts)
        sums[2] += branch_hit
        sums[3] += len(branches)
        if missed_lines or missed_branches:
            uncovered.append(name)
            if missed_lines:
                uncovered.append(f"  lines {ranges(missed_lines)}")
            if missed_branches:
                uncovered.append("  branches " + " ".join(f"{n}:{kind}" for n, kind in missed_branches))

    for rule in rules:
        print(f"exclusion {rule['where']}: {rule['lines']} lines, {rule['points']} points "
              f"of which {rule['hit']} were hit: {rule['reason']}")
        if rule["lines"] == 0:
            problems.append(f"{rule['where']}: exclusion {rule['glob']} {rule['selector']} matches no line")
    for name in by_file:
        if name.startswith(args.rtl + "/") and name not in all_files:
            problems.append(f"coverage data names {name}, which is not an RTL source")

    width = max(len(r[0]) for r in rows)

    def figures(line_hit, line_total, branch_hit, branch_total):
        line_text = f"{line_hit}/{line_total} {percent(line_hit, line_total):5.1f}%" if line_total else "no points"
        branch_text = (f"{branch_hit}/{branch_total} {percent(branch_hit, branch_total):5.1f}%"
                       if branch_total else "no points")
        return f"{line_text:>16}  {branch_text:>16}"

    table = [f"{'file':<{width}}  {'lines':>16}  {'branches':>16}  excluded lines"]
    for name, line_hit, line_total, branch_hit, branch_total, excluded in rows:
        if name not in shared:
            table.append(f"{name:<{width}}  {figures(line_hit, line_total, branch_hit, branch_total)}  {excluded}")
    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    table.append(f"{'total':<{width}}  {figures(*totals)}")
    if shared:
        table.append(f"shared files, without a limit")
        for name, line_hit, line_total, branch_hit, branch_total, excluded in rows:
            if name in shared:
                table.append(f"{name:<{width}}  {figures(line_hit, line_total, branch_hit, branch_total)}  {excluded}")
        table.append(f"{'shared total':<{width}}  {figures(*shared_totals)}")
    (report_dir / "code.txt").write_text("\n".join(table) + "\n")
    (report_dir / "uncovered.txt").write_text("\n".join(uncovered) + "\n")
    print("\n".join(table))
    print(f"line coverage {line_pct:.1f}%, branch coverage {branch_pct:.1f}% of the RTL"
          + (" outside the shared files" if shared else ""))
    print(f"uncovered lines and branches: {report_dir / 'uncovered.txt'}")

    if totals[1] == 0 or totals[3] == 0:
        problems.append("no line or branch points in the RTL")
    if line_pct < args.min_line:
        problems.append(f"line coverage {line_pct:.1f}% is below {args.min_line:g}%")
    if branch_pct < args.min_branch:
        problems.append(f"branch coverage {branch_pct:.1f}% is below {args.min_branch:g}%")
    return problems


def toggle_coverage(points, rtl):
    toggles = [e["count"] for k, e in points.items() if k[3] == "toggle" and k[0].startswith(rtl + "/")]
    if toggles:
        hit = sum(1 for count in toggles if count > 0)
        print(f"toggle coverage of the RTL (not a limit): {hit}/{len(toggles)} "
              f"{percent(hit, len(toggles)):.1f}%")


def plan_points(path):
    points = []
    inside = False
    lines = Path(path).read_text().splitlines()
    for number, text in enumerate(lines):
        underline = lines[number + 1] if number + 1 < len(lines) else ""
        if underline and set(underline) <= set("=-~^") and len(underline) >= len(text) > 0:
            inside = text.strip() == "Cover points"
            continue
        match = PLAN_POINT.match(text)
        if inside and match:
            points.append(match.group(1))
    return points


def read_known_misses(path):
    known = {}
    if not path:
        return known
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 2)
        if len(parts) < 3:
            raise RuntimeError(f"{path}:{number}: a known miss needs a point, a bin and a reason")
        known[(parts[0], parts[1])] = parts[2]
    return known


def data_cover_counts(points):
    """Counts of the cover properties, labelled POINT__BIN, summed over instances and runs."""
    counts = {}
    problems = []
    for (name, line, _, kind, label), entry in sorted(points.items()):
        if kind != "user":
            continue
        label = ESCAPED.sub(lambda match: chr(int(match.group(1), 16)), label)
        point, sep, bin_name = label.partition("__")
        if not sep or not point or not bin_name:
            problems.append(f"{name}:{line}: cover property {label} is not labelled POINT__BIN")
            continue
        counts[(point, bin_name)] = counts.get((point, bin_name), 0) + entry["count"]
    if not counts:
        problems.append("no cover properties in the coverage data")
    return counts, problems


def cover_points(args, logs, data_counts=None):
    problems = []
    try:
        known = read_known_misses(args.known_misses)
    except RuntimeError as error:
        known = {}
        problems.append(str(error))
    hits = {}
    order = []
    if data_counts is not None:
        hits = dict(data_counts)
        order = sorted(data_counts)
        logs = {}
    for case, text in logs.items():
        found = COVER_LINE.findall(text)
        for line in text.splitlines():
            if line.startswith("cover ") and not COVER_LINE.match(line):
                problems.append(f"{case}: unparsed cover line: {line}")
        if not found:
            problems.append(f"{case}: no cover counts in the log")
        for point, bin_name, count in found:
            key = (point, bin_name)
            if key not in hits:
                hits[key] = 0
                order.append(key)
            hits[key] += int(count)
        for name, value in INFO_LINE.findall(text):
            hits.setdefault(("info", name), 0)
            hits[("info", name)] = max(hits[("info", name)], int(value))

    planned = plan_points(args.plan)
    if not planned:
        problems.append(f"{args.plan}: no cover points found in its Cover points section")
    seen = {point for point, _ in order}
    print("cover points")
    for point, bin_name in order:
        count = hits[(point, bin_name)]
        note = ""
        if (point, bin_name) in known:
            note = f" (known miss: {known[(point, bin_name)]})" if count == 0 else " (hit, listed as a known miss)"
        print(f"  {point} {bin_name} {count}{note}")
        if count == 0 and (point, bin_name) not in known:
            problems.append(f"cover point {point} bin {bin_name} never hit")
    for name, value in sorted((n, v) for (p, n), v in hits.items() if p == "info"):
        print(f"  (info) {name} {value}")
    for point, bin_name in known:
        if (point, bin_name) not in hits:
            problems.append(f"known miss {point} {bin_name} is not a counted bin")
    for point in planned:
        if point not in seen:
            problems.append(f"cover point {point} of the test plan is not counted by the testbench")
    for point in sorted(seen - set(planned)):
        problems.append(f"cover point {point} is counted but not in the test plan")
    return problems


def main():
    args = parse_args()
    out = Path(args.out)
    report_dir = out / "report"
    report_dir.mkdir(parents=True, exist_ok=True)
    problems = []

    data = []
    logs = {}
    for path in args.data:
        if Path(path).is_file():
            data.append(path)
        else:
            problems.append(f"no coverage data file {path}")
    for case in args.cases:
        folder = out / "cases" / case
        found = sorted(folder.glob("*.dat"))
        log = folder / "sim.log"
        if not found:
            problems.append(f"{case}: no coverage data in {folder}")
        data.extend(str(p) for p in found)
        if log.exists():
            logs[case] = log.read_text(errors="replace")
        else:
            problems.append(f"{case}: no simulation log")

    data_counts = None
    try:
        if not data:
            raise RuntimeError("no coverage data at all")
        merged = report_dir / "merged.dat"
        run([args.tool, "--write", str(merged)] + data)
        run([args.tool, "--annotate", str(report_dir / "annotated"), "--annotate-min", "1", str(merged)])
        points = read_points(merged, os.getcwd())
        problems += code_coverage(args, points, report_dir)
        toggle_coverage(points, args.rtl)
        if args.cover_source == "data":
            data_counts, found = data_cover_counts(points)
            problems += found
    except RuntimeError as error:
        problems.append(str(error))
    if args.cover_source == "data" and data_counts is None:
        problems.append("no cover point counts, because the coverage data was not read")
        data_counts = {}
    problems += cover_points(args, logs, data_counts)

    for problem in problems:
        print(f"coverage: {problem}")
    print(f"coverage: {'failed' if problems else 'passed'}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
