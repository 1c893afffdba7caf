#!/usr/bin/env python3
"""Deliberate one-line RTL faults for measuring the tests.

  mutants.py draw UNIT COUNT   draw lines of a unit with shuf and add rows to table.csv
  mutants.py run               apply each row to a copy of the tree and run its test
"""

import argparse
import concurrent.futures
import csv
import hashlib
import random
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "mutants" / "table.csv"
HEADING = ("# Deliberate test bugs. Each row is one fault planted in a copy of the "
           "tree by mutants.py run, never in the product.\n")
WAIVERS = ROOT / "mutants" / "waivers.csv"
MAX_WAIVERS = 2
FIELDS = ["id", "unit", "file", "line", "operator", "old", "new", "test"]

MUL_FILES = ["rtl/bnt_pkg.sv", "-F", "rtl/mont_mul.f"]
LANE_FILES = MUL_FILES + ["-F", "rtl/datapath.f"]
TOP_FILES = ["-F", "rtl/bnt.f"]

# unit: (kind, files drawn from, default test, top and files of the build check)
UNITS = {
    "mul": ("datapath", ["rtl/mul/*.sv"], "test-mul", ("bnt_mont_mul", MUL_FILES)),
    "lane": ("datapath", ["rtl/lane/*.sv"], "test-lane", ("bnt_lane", LANE_FILES)),
    "twiddle": ("datapath", ["rtl/twiddle/*.sv"], "test-twiddle", ("bnt_top", TOP_FILES)),
    "spad": ("datapath", ["rtl/spad/*.sv"], "test-agen", ("bnt_top", TOP_FILES)),
    "csr": ("control", ["rtl/csr/*.sv"], "test-top", ("bnt_top", TOP_FILES)),
    "cmd_queue": ("control", ["rtl/cmdq/*.sv"], "test-top", ("bnt_top", TOP_FILES)),
    "seq": ("control", ["rtl/seq/*.sv"], "test-top", ("bnt_top", TOP_FILES)),
    "agen": ("control", ["rtl/agen/*.sv"], "test-agen", ("bnt_top", TOP_FILES)),
    "dma": ("control", ["rtl/dma/*.sv"], "test-dma", ("bnt_top", TOP_FILES)),
    "fourstep": ("control", ["rtl/seq/bnt_seq_fourstep.sv", "rtl/seq/bnt_seq_fourstep_req.sv"],
                 "case:fs_o6_w16_l4", ("bnt_top", TOP_FILES)),
    "bitrev": ("control", ["rtl/seq/bnt_seq_bitrev.sv"], "test-reversal", ("bnt_top", TOP_FILES)),
    "stream": ("datapath", ["rtl/twiddle/bnt_twiddle_stream.sv"], "test-twiddle",
               ("bnt_top", TOP_FILES)),
}

# lines that belong to declarations, assertions or simulation only
SKIP = re.compile(r"^\s*(module|endmodule|import|input|output|inout|parameter|localparam|"
                  r"typedef|function|endfunction|`|\)|\(|//)|assert|assume|cover|property|"
                  r"\|->|\|=>|##|\$past|\$stable|\$rose|\$fell|\$error|\$fatal|\$display|"
                  r"disable iff|initial")


def code_of(line):
    return line.split("//", 1)[0].rstrip("\n")


def outside_brackets(text, start):
    """True outside index ranges and outside the width of a cast such as (W + 1)'(x)."""
    if text[:start].count("[") != text[:start].count("]"):
        return False
    return not any(cast.start() < start < cast.end() for cast in re.finditer(r"\([^()]*\)'", text))


def op_invert(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        ternary = re.match(r"^(.*?(?:<=|=)\s*)([^?;=]+?)(\s*\?.*)$", code)
        if ternary and "?" not in ternary.group(1):
            return ternary.group(1) + "!(" + ternary.group(2) + ")" + ternary.group(3)
        return None
    depth, start = 0, match.end() - 1
    for index in range(start, len(code)):
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth == 0:
            return code[:start + 1] + "!(" + code[start + 1:index] + "))" + code[index + 1:]
    return None


def op_swap_equal(code):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", code)
    if not match:
        return None
    other = "!=" if match.group(1) == "==" else "=="
    return code[:match.start()] + other + code[match.end():]


def op_swap_add(code):
    for match in re.finditer(r"(?<=[\w)\]}])\s([+-])\s(?=[\w({])", code):
        if outside_brackets(code, match.start()):
            other = "-" if match.group(1) == "+" else "+"
            return code[:match.start(1)] + other + code[match.end(1):]
    return None


def op_off_by_one(code):
    for match in re.finditer(r"(?<![\w'.$])(\d+)(?![\w'.])", code):
        if outside_brackets(code, match.start()):
            return code[:match.start()] + str(int(match.group(1)) + 1) + code[match.end():]
    return None


def op_stuck_valid(code):
    match = re.match(r"^(\s*(?:assign\s+)?\w*valid\w*(?:\[[^\]]*\])?\s*(?:<=|=)\s*)([^;]+);", code)
    if not match or match.group(2).strip() in ("1'b0", "'0", "0"):
        return None
    return match.group(1) + "1'b0;" + code[match.end():]


def op_drop_term(code):
    """Remove the operand after the first && or ||, up to the next one at its level."""
    match = re.search(r"\s*(&&|\|\|)\s*", code)
    if not match:
        return None
    depth = 0
    for index in range(match.end(), len(code)):
        depth += {"(": 1, "[": 1, "{": 1, ")": -1, "]": -1, "}": -1}.get(code[index], 0)
        rest = code[index:]
        if depth < 0 or (depth == 0 and (rest[:2] in ("&&", "||") or rest[0] in ";?,")):
            if rest[0] in ");,":
                return code[:match.start()] + rest
            return code[:match.start()] + " " + rest
    return None


def op_swap_logic(code):
    match = re.search(r"&&|\|\|", code)
    if not match:
        return None
    other = "||" if match.group(0) == "&&" else "&&"
    return code[:match.start()] + other + code[match.end():]


OPERATORS = {
    "invert-condition": op_invert,
    "swap-equality": op_swap_equal,
    "swap-add-subtract": op_swap_add,
    "off-by-one": op_off_by_one,
    "stuck-valid": op_stuck_valid,
    "drop-term": op_drop_term,
    "swap-and-or": op_swap_logic,
}


def unit_files(unit):
    files = []
    for pattern in UNITS[unit][1]:
        files.extend(sorted(ROOT.glob(pattern)))
    return [path.relative_to(ROOT).as_posix() for path in files]


def candidates(unit):
    rows = []
    for name in unit_files(unit):
        lines = (ROOT / name).read_text().splitlines()
        for number, line in enumerate(lines, 1):
            code = code_of(line)
            if not code.strip() or SKIP.search(code):
                continue

            # elaboration checks stop the build, so they make no mutants
            if any(re.search(r"\$(error|fatal)", near) for near in lines[max(number - 4, 0):number + 3]):
                continue
            if any(operator(code) not in (None, code) for operator in OPERATORS.values()):
                rows.append(f"{name}:{number}")
    return rows


def read_table():
    if not TABLE.exists():
        return []
    lines = [line for line in TABLE.read_text().splitlines(True) if not line.startswith("#")]
    return list(csv.DictReader(lines))


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        handle.write(HEADING)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [entry for entry in candidates(args.unit)
            if tuple(entry.rsplit(":", 1)) not in taken]
    if len(pool) < args.count:
        sys.exit(f"mutants: {args.unit} has {len(pool)} candidate lines, {args.count} asked")

    # shuf takes its randomness from a byte stream fixed by the seed
    stream = b"".join(hashlib.sha256(f"{args.seed}:{i}".encode()).digest() for i in range(4096))
    with tempfile.NamedTemporaryFile() as source:
        source.write(stream)
        source.flush()
        drawn = subprocess.run(["shuf", "-n", str(args.count), "--random-source", source.name],
                               input="\n".join(pool) + "\n", capture_output=True, text=True,
                               check=True).stdout.split()

    choice = random.Random(args.seed)
    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    for entry in drawn:
        name, number = entry.rsplit(":", 1)
        line = (ROOT / name).read_text().splitlines()[int(number) - 1]
        code = code_of(line)
        usable = [op for op, function in OPERATORS.items() if function(code) not in (None, code)]
        operator = choice.choice(usable)
        new_code = OPERATORS[operator](code)
        rows.append({
            "id": str(next_id), "unit": args.unit, "file": name, "line": number,
            "operator": operator, "old": code.strip(), "new": new_code.strip(),
            "test": UNITS[args.unit][2],
        })
        next_id += 1
    write_table(rows)
    print(f"mutants: {len(drawn)} rows added for {args.unit}")


def apply(row, tree):
    path = tree / row["file"]
    lines = path.read_text().splitlines(True)
    index = int(row["line"]) - 1
    if index >= len(lines) or code_of(lines[index]).strip() != row["old"]:
        return False
    line = lines[index]
    indent = line[:len(line) - len(line.lstrip())]
    comment = line[len(code_of(line)):].rstrip("\n")
    lines[index] = indent + row["new"] + comment + "\n"
    path.write_text("".join(lines))
    return True


def run_one(row, args):
    tree = Path(args.build) / f"m{row['id']}"
    if tree.exists():
        shutil.rmtree(tree)
    shutil.copytree(ROOT, tree, ignore=shutil.ignore_patterns(".git", "build", "__pycache__"))
    if not apply(row, tree):
        return "line gone"
    top, files = UNITS[row["unit"]][3]
    check = subprocess.run(["slang", "--top", top, *files], cwd=tree,
                           capture_output=True, text=True)
    if check.returncode != 0:
        return "does not build"

    # a test named case:NAME is one top-level case
    target = [row["test"]]
    if row["test"].startswith("case:"):
        target = ["test-top", f"TOP_CASES={row['test'][5:]}"]
    log = tree / "mutant.log"
    with open(log, "w") as handle:
        try:
            result = subprocess.run(["make", f"BUILD={tree / 'build'}", f"PYTHON={sys.executable}",
                                     "JOBS=2", *target],
                                    cwd=tree, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=args.timeout)
        except subprocess.TimeoutExpired:
            return "time-out"
    return "killed" if result.returncode != 0 else "survived"


def run(args):
    rows = read_table()
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        sys.exit("mutants: no rows to run")
    Path(args.build).mkdir(parents=True, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda row: run_one(row, args), rows))
    counts = {}
    for row, outcome in zip(rows, outcomes):
        counts[outcome] = counts.get(outcome, 0) + 1
        print(f"{row['id']:>3} {row['unit']:<10} {row['file']}:{row['line']} "
              f"{row['operator']:<18} {row['test']}: {outcome}")
    print("mutants: " + ", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items())))

    # a survivor passes only when it is waived with a reason, two at the most
    waivers = read_waivers()
    waived = [row["id"] for row, outcome in zip(rows, outcomes)
              if outcome == "survived" and row["id"] in waivers]
    for row_id in waived:
        print(f"mutants: {row_id} survived, waived: {waivers[row_id]}")
    if len(waivers) > MAX_WAIVERS:
        print(f"mutants: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
        return 1
    return 0 if counts.get("killed", 0) + len(waived) == len(rows) else 1


def read_waivers():
    waivers = {}
    if WAIVERS.exists():
        with open(WAIVERS, newline="") as handle:
            for row in csv.DictReader(line for line in handle if not line.startswith("#")):
                waivers[row["id"]] = row["reason"]
    return waivers


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("unit", choices=sorted(UNITS))
    draw_parser.add_argument("count", type=int)
    draw_parser.add_argument("--seed", type=int, default=1)
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    run_parser.add_argument("--jobs", type=int, default=2)
    run_parser.add_argument("--timeout", type=int, default=1200)
    run_parser.add_argument("--ids", nargs="*", default=[])
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
