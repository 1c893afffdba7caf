#!/usr/bin/env python3

import argparse
import concurrent.futures
import csv
import difflib
import hashlib
import random
import re
import resource
import shlex
import shutil
import subprocess
import sys
import tempfile
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "mutants" / "table.csv"
HEADING = ("# deliberate test bugs, each a fault that mutants.py run plants in a copy of the tree "
           "and never in the product\n")

# rows placed by hand, apart from the draws
DIRECTED = ROOT / "mutants" / "directed.csv"
PROOFS = ROOT / "mutants" / "proofs"
WAIVERS = ROOT / "mutants" / "waivers.csv"
# waivers allowed for each engine's rows
MAX_WAIVERS = 2
UNRESOLVED = ROOT / "mutants" / "unresolved.csv"
# rows that left the table, with the reason
LEFT = ROOT / "mutants" / "left.csv"
FIELDS = ["id", "unit", "file", "line", "operator", "old", "new", "test"]
LINES_PER_ROW = 100
PROOF_SECONDS = 600

MUL_FILES = ["rtl/bnt_pkg.sv", "-F", "rtl/mont_mul.f"]
LANE_FILES = MUL_FILES + ["-F", "rtl/datapath.f"]
TOP_FILES = ["-F", "rtl/bnt.f"]

# unit benches in the order they are tried, cheapest first
MUL_BENCHES = [f"test-mul-{width}" for width in (16, 32, 64, 256)]
LANE_BENCHES = [f"test-lane-{width}" for width in (16, 32, 64, 256)]
TWIDDLE_BENCHES = [f"test-twiddle-{build}" for build in ("16-6", "64-4", "32-8", "256-12")]
AGEN_BENCHES = [f"test-agen-{build}" for build in ("1-16-6", "4-16-6", "2-32-6", "4-256-5")] + [
    "test-agen-perf"]
REVERSAL_BENCHES = [f"test-reversal-{log}" for log in (4, 5, 6, 7, 8)] + ["test-reversal-rate"]
DMA_BENCHES = ["test-dma-16", "test-dma-256"] + REVERSAL_BENCHES
# the RAM wrapper's macro branch is built only here
MACRO_BENCHES = [f"test-agen-macros-{build}" for build in ("4-256-8", "2-32-11")]

# MSM engine
MSM_FILES = ["-F", "rtl/msm.f"]
MSM_SCHED_BENCHES = [f"test-msm-sched-{build}" for build in ("c4k1", "c6k4", "c6k3q64", "c10k4")]
MSM_REDUCE_BENCHES = [f"test-msm-reduce-{build}" for build in (
    "c5k1s1", "c4k2s2one", "c4k4s8", "c6k3s4", "c6k2s8t", "c6k2s8f", "c8k4s1one", "c12k1s32",
    "c10k4s16f", "c10k4s16r", "c10k4s16rt")]
MSM_PADD_BENCHES = [f"test-msm-padd-{build}" for build in ("64", "64b16", "61b15", "384")]
MSM_STREAM_BENCHES = [f"test-msm-stream-{build}" for build in ("64", "384", "64-macros")]
MSM_RECODER_BENCHES = [f"test-msm-recoder-{build}" for build in (
    "4-1-fff1", "5-3-1fffffd9", "4-4-r", "7-3-r", "10-4-r", "12-2-r")]


class Unit:
    def __init__(self, kind, patterns, benches, build, cases="ntt"):
        self.kind = kind
        self.patterns = patterns
        self.benches = benches
        self.build = build
        self.cases = cases


# top-level cases of each engine: the folder, and the generator that turns a case into a script
# (None for the NTT engine's own, the default of dv/run_top.py)
CASE_SETS = {
    "ntt": ("dv/tests/cases", None),
    "msm": ("dv/msm/tests/cases", "dv/msm/tb/msm_case.py"),
}


# a file belongs to the first unit whose pattern matches it, so a new file in rtl/seq joins
# the sequencer unless a unit above claims it
UNITS = {
    "fourstep": Unit("control", ["rtl/seq/bnt_seq_fourstep*.sv"], [], ("bnt_top", TOP_FILES)),
    "bitrev": Unit("control", ["rtl/seq/bnt_seq_bitrev.sv"], REVERSAL_BENCHES,
                   ("bnt_top", TOP_FILES)),
    "seq": Unit("control", ["rtl/seq/*.sv"], [], ("bnt_top", TOP_FILES)),
    "cmd_queue": Unit("control", ["rtl/cmdq/*.sv"], [], ("bnt_top", TOP_FILES)),
    "csr": Unit("control", ["rtl/csr/*.sv"], [], ("bnt_top", TOP_FILES)),
    "dma": Unit("control", ["rtl/dma/*.sv"], DMA_BENCHES, ("bnt_top", TOP_FILES)),
    "agen": Unit("control", ["rtl/agen/*.sv"], AGEN_BENCHES, ("bnt_top", TOP_FILES)),
    "common": Unit("control", ["rtl/common/*.sv"],
                   REVERSAL_BENCHES + AGEN_BENCHES + MACRO_BENCHES, ("bnt_top", TOP_FILES)),
    "top": Unit("control", ["rtl/bnt_top.sv"], [], ("bnt_top", TOP_FILES)),
    "mul": Unit("datapath", ["rtl/mul/*.sv"], MUL_BENCHES, ("bnt_mont_mul", MUL_FILES)),
    "lane": Unit("datapath", ["rtl/lane/*.sv"], LANE_BENCHES, ("bnt_lane", LANE_FILES)),
    "stream": Unit("datapath", ["rtl/twiddle/bnt_twiddle_stream.sv"], TWIDDLE_BENCHES,
                   ("bnt_top", TOP_FILES)),
    "twiddle": Unit("datapath", ["rtl/twiddle/*.sv"], TWIDDLE_BENCHES, ("bnt_top", TOP_FILES)),
    "spad": Unit("datapath", ["rtl/spad/*.sv"], AGEN_BENCHES + REVERSAL_BENCHES,
                 ("bnt_top", TOP_FILES)),
    "pkg": Unit("datapath", ["rtl/*_pkg.sv"], [], ("bnt_top", TOP_FILES)),
    "msm_sched": Unit("control", ["rtl/msm/bnt_msm_sched.sv", "rtl/msm/bnt_msm_buckets.sv"],
                      MSM_SCHED_BENCHES, ("bnt_msm_top", MSM_FILES), "msm"),
    "msm_reduce": Unit("control", ["rtl/msm/bnt_msm_reduce*.sv"], MSM_REDUCE_BENCHES,
                       ("bnt_msm_top", MSM_FILES), "msm"),
    "msm_stream": Unit("control", ["rtl/msm/bnt_msm_dma.sv", "rtl/msm/bnt_msm_loader.sv"],
                       MSM_STREAM_BENCHES, ("bnt_msm_top", MSM_FILES), "msm"),
    "msm_padd": Unit("datapath", ["rtl/msm/bnt_msm_padd*.sv"], MSM_PADD_BENCHES,
                     ("bnt_msm_top", MSM_FILES), "msm"),
    "msm_recoder": Unit("datapath", ["rtl/msm/bnt_msm_recoder.sv"], MSM_RECODER_BENCHES,
                        ("bnt_msm_top", MSM_FILES), "msm"),
    # the package's constant functions also reach the recoder and the bucket RAM, whose
    # benches run in seconds, so they are tried before the top-level cases
    "msm_control": Unit("control", ["rtl/msm/*.sv"],
                        [MSM_RECODER_BENCHES[0], MSM_SCHED_BENCHES[0]],
                        ("bnt_msm_top", MSM_FILES), "msm"),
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


# units and their files

def owners():
    owner = {}
    for unit, entry in UNITS.items():
        for pattern in entry.patterns:
            for path in sorted(ROOT.glob(pattern)):
                owner.setdefault(path.relative_to(ROOT).as_posix(), unit)
    return owner


def unit_files(unit):
    return sorted(name for name, owner in owners().items() if owner == unit)


def logic_lines(name):
    return sum(1 for line in (ROOT / name).read_text().splitlines()
               if line.strip() and not line.strip().startswith("//"))


def candidates(unit, only_files=None):
    rows = []
    for name in unit_files(unit):
        if only_files and name not in only_files:
            continue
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


# the table

def read_table(path=TABLE):
    if not path.exists():
        return []
    lines = [line for line in path.read_text().splitlines(True) if not line.startswith("#")]
    return list(csv.DictReader(lines))


def write_directed(rows):
    text = DIRECTED.read_text()
    heading = "".join(line for line in text.splitlines(True) if line.startswith("#"))
    with open(DIRECTED, "w", newline="") as handle:
        handle.write(heading)
        writer = csv.DictWriter(handle, fieldnames=FIELDS + ["reason"], lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        handle.write(HEADING)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def read_waivers(path=WAIVERS):
    waivers = {}
    if path.exists():
        with open(path, newline="") as handle:
            for row in csv.DictReader(line for line in handle if not line.startswith("#")):
                waivers[row["id"]] = row["reason"]
    return waivers


def due_rows(unit, rows):
    lines = sum(logic_lines(name) for name in unit_files(unit))
    present = sum(1 for row in rows if row["unit"] == unit)
    return lines, present, max(round(lines / LINES_PER_ROW) - present, 0)


def count(args):
    rows = read_table()
    listed = owners()
    unowned = sorted(path.relative_to(ROOT).as_posix() for path in ROOT.glob("rtl/**/*.sv")
                     if path.relative_to(ROOT).as_posix() not in listed)
    total_lines = total_rows = control_rows = 0
    print(f"{'unit':<10} {'kind':<9} {'lines':>6} {'rows':>5} {'due':>4}")
    for unit, entry in UNITS.items():
        lines, present, due = due_rows(unit, rows)
        print(f"{unit:<10} {entry.kind:<9} {lines:>6} {present:>5} {due:>4}")
        total_lines += lines
        total_rows += present
        control_rows += present if entry.kind == "control" else 0
    print(f"{'all':<10} {'':<9} {total_lines:>6} {total_rows:>5}, {control_rows} in control logic")
    for name in unowned:
        print(f"mutants: {name} belongs to no unit")
    return 1 if unowned else 0


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [entry for entry in candidates(args.unit, args.files)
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

        # the test is left empty for seek to fill in
        rows.append({
            "id": str(next_id), "unit": args.unit, "file": name, "line": number,
            "operator": operator, "old": code.strip(), "new": new_code.strip(), "test": "",
        })
        next_id += 1
    write_table(rows)
    print(f"mutants: {len(drawn)} rows added for {args.unit}")


def draw_due(args):
    """Draw the rows still due in every unit, or in the units named."""
    unknown = [unit for unit in args.units if unit not in UNITS]
    if unknown:
        sys.exit(f"mutants: no such unit: {' '.join(unknown)}")
    for unit in args.units or list(UNITS):
        _, _, due = due_rows(unit, read_table())
        if due:
            draw(argparse.Namespace(unit=unit, count=due, seed=args.seed, files=[]))


def follow(args):
    write_table(follow_rows(read_table(), args))
    if DIRECTED.exists():
        write_directed(follow_rows(read_table(DIRECTED), args))


def record_left(row, reason):
    rows = read_table(LEFT)
    heading = "".join(line for line in LEFT.read_text().splitlines(True) if line.startswith("#"))
    with open(LEFT, "w", newline="") as handle:
        handle.write(heading)
        writer = csv.DictWriter(handle, fieldnames=FIELDS + ["reason"], lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows + [{**{field: row[field] for field in FIELDS}, "reason": reason}])


def squeeze(text):
    return re.sub(r"\s+", "", text)


def respace(row, code):
    """Carries a row over a change of spacing alone: the fault's edits are made to the new text."""
    old = row["old"]
    where = dict(zip([index for index, char in enumerate(old) if not char.isspace()],
                     [index for index, char in enumerate(code) if not char.isspace()]))

    def boundary(index):
        if index == 0:
            return 0
        if not old[index - 1].isspace():
            return where[index - 1] + 1
        following = [where[at] for at in range(index, len(old)) if at in where]
        return following[0] if following else len(code)

    matcher = difflib.SequenceMatcher(None, old, row["new"], autojunk=False)
    new, last = "", 0
    for tag, start, end, new_start, new_end in matcher.get_opcodes():
        if tag != "equal":
            new += code[last:boundary(start)] + row["new"][new_start:new_end]
            last = boundary(end)
    row["old"], row["new"] = code, new + code[last:]
    print(f"mutants: {row['id']} respaced: {row['old']} -> {row['new']}")


def follow_rows(rows, args):
    kept = []
    for row in rows:
        old_number = int(row["line"])
        names = [row["file"]] + [name for name in unit_files(row["unit"]) if name != row["file"]]
        found = None
        for name in names:
            path = ROOT / name
            if not path.exists():
                continue
            lines = path.read_text().splitlines()
            matches = [number for number, line in enumerate(lines, 1)
                       if code_of(line).strip() == row["old"]]
            if not matches:
                matches = [number for number, line in enumerate(lines, 1)
                           if squeeze(code_of(line)) == squeeze(row["old"])]
                if matches:
                    respace(row, code_of(lines[matches[0] - 1]).strip())
            if matches:
                found = (name, min(matches, key=lambda number: abs(number - old_number)))
                if len(matches) > 1 and old_number not in matches:
                    print(f"mutants: {row['id']} matches {len(matches)} lines of {name}, "
                          f"the nearest is taken")
                break
        if found is None:
            print(f"mutants: {row['id']} gone: {row['file']}:{row['line']} {row['old']}")
            if not args.keep_gone:
                record_left(row, "line gone, its old text is on no line of its unit")
                continue
        elif (found[0], str(found[1])) != (row["file"], row["line"]):
            print(f"mutants: {row['id']} moved: {row['file']}:{row['line']} -> "
                  f"{found[0]}:{found[1]}")
            row["file"], row["line"] = found[0], str(found[1])
        kept.append(row)
    return kept


# running

def apply(row, tree):
    path = tree / row["file"]
    if not path.exists():
        return False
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


def make_tree(row, build):
    tree = Path(build) / f"m{row['id']}"
    if tree.exists():
        shutil.rmtree(tree)
    shutil.copytree(ROOT, tree, ignore=shutil.ignore_patterns(".git", "build", "__pycache__"))
    if not apply(row, tree):
        return tree, "line gone"
    top, files = UNITS[row["unit"]].build
    check = subprocess.run(["slang", "--top", top, *files], cwd=tree,
                           capture_output=True, text=True)
    return tree, "" if check.returncode == 0 else "does not build"


class Runner:
    """Runs tests in a tree. Top-level cases reuse the scripts generated once from the
    unchanged tree, which must pass them, and benches are checked there first as well."""

    def __init__(self, args):
        self.args = args
        self.build = Path(args.build).resolve()
        self.golden = self.build / "golden"
        self.compile_error = re.compile(args.compile_error, re.MULTILINE)
        self.case_seconds = {}
        self.bench_seconds = {}

    def make(self, tree, target, out):
        log = out / "make.log"
        command = ["make", f"BUILD={out}", f"PYTHON={sys.executable}", "JOBS=1", target]
        start = time.monotonic()
        with open(log, "w") as handle:
            try:
                result = subprocess.run(command, cwd=tree, stdout=handle,
                                        stderr=subprocess.STDOUT, timeout=self.args.timeout)
            except subprocess.TimeoutExpired:
                return "time-out", time.monotonic() - start
        seconds = time.monotonic() - start
        if result.returncode == 0:
            return "passed", seconds
        logs = [log] + sorted(out.rglob("*.log"))
        if any(self.compile_error.search(path.read_text(errors="replace")) for path in logs):
            return "does not build", seconds
        return "failed", seconds

    def golden_cases(self, engine):
        return self.golden / ("top" if engine == "ntt" else f"{engine}-top")

    def cases(self, tree, engine, names, out, generate):
        """Run top-level cases of one engine; return {name: (outcome, seconds)}."""
        folder, script = CASE_SETS[engine]
        generator = []
        if not generate:
            scripts = shlex.quote(str(self.golden_cases(engine) / "cases"))
            generator = ["--gen", f"cp -rT {scripts}/{{name}} {{out}}"]
        elif script:
            generator = ["--gen", f"{shlex.quote(sys.executable)} {script} {{case}} {{out}}"]
        sim_run = self.args.sim_run if engine == "ntt" else self.args.msm_sim_run
        command = [sys.executable, "dv/run_top.py", "--cases", folder, "--out", str(out),
                   "--jobs", str(self.args.jobs if generate else 1), "--timeout",
                   str(self.args.timeout), "--run", sim_run, *generator, "--only", *names]
        subprocess.run(command, cwd=tree, stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
        results = {}
        details = {}
        table = out / "results.csv"
        if table.exists():
            for row in csv.DictReader(table.read_text().splitlines()):
                results[row["case"]] = (row["verdict"], float(row["seconds"]))
                details[row["case"]] = row["detail"]
        outcomes = {}
        for name in names:
            verdict, seconds = results.get(name, ("missing", 0.0))
            log = out / "cases" / name / "sim.log"
            text = log.read_text(errors="replace") if log.exists() else ""
            if verdict == "pass":
                outcomes[name] = ("passed", seconds)
            elif verdict == "fail" and self.compile_error.search(text):
                outcomes[name] = ("does not build", seconds)
            elif verdict == "fail" and details.get(name, "").startswith("time-out"):
                outcomes[name] = ("time-out", seconds)
            elif verdict == "fail" and text:
                outcomes[name] = ("failed", seconds)
            else:
                outcomes[name] = ("no result", seconds)
        return outcomes

    def prepare(self, tests, reuse=False):
        """Run the given tests (qualified as by key_of) on the unchanged tree; return the ones
        that do not pass. With reuse, cases that passed in an earlier run into the same folder
        are not run again."""
        benches = sorted({test for test in tests
                          if test and not case_of(test) and not test.startswith("proof:")})
        cases = [case_of(test) for test in tests if case_of(test)]
        broken = []
        for engine in CASE_SETS:
            names = sorted({name for owner, name in cases if owner == engine})
            broken += self.prepare_cases(engine, names, reuse)

        def clean(target):
            out = self.golden / "benches" / target
            out.mkdir(parents=True, exist_ok=True)
            return self.make(ROOT, target, out)

        with concurrent.futures.ThreadPoolExecutor(max_workers=self.args.jobs) as pool:
            for target, (outcome, seconds) in zip(benches, pool.map(clean, benches)):
                self.bench_seconds[target] = seconds
                if outcome != "passed":
                    broken.append(target)
        return broken

    def prepare_cases(self, engine, names, reuse):
        broken = []
        golden = self.golden_cases(engine)
        table = golden / "results.csv"
        earlier = []
        if reuse and table.exists():
            earlier = list(csv.DictReader(table.read_text().splitlines()))
            for row in earlier:
                if row["case"] in names and row["verdict"] == "pass":
                    self.case_seconds[f"{engine}:case:{row['case']}"] = float(row["seconds"])
                    names.remove(row["case"])
        if names:
            for name, (outcome, seconds) in self.cases(ROOT, engine, names, golden,
                                                       True).items():
                self.case_seconds[f"{engine}:case:{name}"] = seconds
                if outcome != "passed":
                    broken.append(f"{engine}:case:{name}")

            # keep the rows of the earlier run beside those of this one
            latest = list(csv.DictReader(table.read_text().splitlines()))
            if earlier and latest:
                fresh = {row["case"] for row in latest}
                with open(table, "w", newline="") as handle:
                    writer = csv.DictWriter(handle, fieldnames=list(latest[0]),
                                            lineterminator="\n")
                    writer.writeheader()
                    writer.writerows([row for row in earlier if row["case"] not in fresh]
                                     + latest)
        return broken

    def seconds(self, test):
        # proofs have no earlier run and can take minutes, so they start among the first
        if test.startswith("proof:"):
            return PROOF_SECONDS
        if case_of(test):
            return self.case_seconds.get(test, 0.0)
        return self.bench_seconds.get(test, 0.0)

    def prove(self, tree, name, out):
        """Check the tree's design against the unchanged one from reset with dprove of ABC.
        The proof file holds the read command with {design} for the tree's folder."""
        spec = (PROOFS / f"{name}.ys").read_text()
        top = re.search(r"--top\s+(\S+)", spec).group(1)
        script = []
        for side, design in (("gold", ROOT), ("gate", tree)):
            script += [spec.replace("{design}", str(design)).strip(), f"hierarchy -top {top}",
                       "proc", "flatten", "memory -nomap", "memory_map", "opt_clean",
                       f"rename {top} {side}", f"design -stash {side}"]

        # every register starts at zero in both designs, and undriven wires are zero
        script += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
                   "miter -equiv -flatten gold gate miter", "hierarchy -top miter", "techmap",
                   "opt -fast", "setundef -undriven -zero", "setundef -init -zero", "dffunmap",
                   "aigmap", "write_aiger -zinit miter.aig"]
        (out / "miter.ys").write_text("\n".join(script) + "\n")
        start = time.monotonic()
        try:
            with open(out / "proof.log", "w") as handle:
                built = subprocess.run(["yosys", "-q", "-l", "yosys.log", "miter.ys"], cwd=out,
                                       stdout=handle, stderr=subprocess.STDOUT,
                                       timeout=self.args.timeout)
                if built.returncode != 0:
                    return "does not build"
                left = self.args.timeout - (time.monotonic() - start)
                subprocess.run(["yosys-abc", "-c", "read_aiger miter.aig; print_stats; dprove -v"],
                               cwd=out, stdout=handle, stderr=subprocess.STDOUT, timeout=left)
        except subprocess.TimeoutExpired:
            return "time-out"
        text = (out / "proof.log").read_text(errors="replace")
        if re.search(r"not equivalent", text, re.IGNORECASE):
            return "not equivalent"
        # a miter that is constant zero once simplified is reported as unsatisfiable
        if "Networks are equivalent" in text or re.search(r"^UNSATISFIABLE\b", text, re.MULTILINE):
            return "proved equivalent"
        return "undecided"

    def test(self, tree, test, out):
        """Run one test in a mutant tree: killed, survived, proved equivalent, not equivalent,
        undecided, does not build, time-out."""
        out.mkdir(parents=True, exist_ok=True)
        if test.startswith("proof:"):
            return self.prove(tree, test[6:], out)
        if case_of(test):
            engine, name = case_of(test)
            outcome, _ = self.cases(tree, engine, [name], out, False)[name]
        else:
            outcome, _ = self.make(tree, test, out)
        return {"passed": "survived", "failed": "killed"}.get(outcome, outcome)


def key_of(row, test=None):
    """A row's test as the runner names it, with the engine of a top-level case in front
    (msm:case:NAME), because the two engines have cases of the same name."""
    test = row["test"] if test is None else test
    if test.startswith("case:"):
        return f"{UNITS[row['unit']].cases}:{test}"
    return test


def case_of(key):
    """(engine, name) of a qualified top-level case, else None."""
    engine, sep, name = key.partition(":case:")
    return (engine, name) if sep and engine in CASE_SETS else None


def run_one(row, runner, broken):
    if not row["test"]:
        return "no test"
    if key_of(row) in broken:
        return "test fails unchanged"
    tree, problem = make_tree(row, runner.build)
    if problem:
        return problem
    outcome = runner.test(tree, key_of(row), tree / "run")
    if outcome in ("killed", "survived", "proved equivalent") and not runner.args.keep:
        shutil.rmtree(tree, ignore_errors=True)
    return outcome


def run(args):
    started = time.monotonic()
    rows = read_table() + read_table(DIRECTED)
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        sys.exit("mutants: no rows to run")
    runner = Runner(args)
    runner.build.mkdir(parents=True, exist_ok=True)
    broken = runner.prepare([key_of(row) for row in rows])
    for test in broken:
        print(f"mutants: {test} does not pass on the unchanged tree")

    # the longest runs start first, so the last ones to finish are short
    order = sorted(rows, key=lambda row: -runner.seconds(key_of(row)))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = dict(zip((row["id"] for row in order),
                           pool.map(lambda row: run_one(row, runner, broken), order)))
    outcomes = [results[row["id"]] for row in rows]
    counts = {}
    for row, outcome in zip(rows, outcomes):
        counts[outcome] = counts.get(outcome, 0) + 1
        print(f"{row['id']:>3} {row['unit']:<10} {row['file']}:{row['line']} "
              f"{row['operator']:<18} {row['test']}: {outcome}")
    print("mutants: " + ", ".join(f"{number} {outcome}" for outcome, number in sorted(counts.items())))
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"mutants: {usage.ru_utime + usage.ru_stime:.0f} s of CPU, "
          f"{time.monotonic() - started:.0f} s in all")

    # a survivor passes only when it is waived with a reason, two at the most
    waivers = read_waivers()
    waived = [row["id"] for row, outcome in zip(rows, outcomes)
              if outcome == "survived" and row["id"] in waivers]
    for row_id in waived:
        print(f"mutants: {row_id} survived, waived: {waivers[row_id]}")
    # each engine has its own draw of deliberate test bugs, and its own allowance of waivers
    engines = {row["id"]: UNITS[row["unit"]].cases for row in read_table() + read_table(DIRECTED)}
    for engine in CASE_SETS:
        mine = [row_id for row_id in waivers if engines.get(row_id) == engine]
        if len(mine) > MAX_WAIVERS:
            print(f"mutants: {len(mine)} waivers of the {engine} rows, at most {MAX_WAIVERS} "
                  f"are allowed")
            return 1
    unknown = [row_id for row_id in waivers if row_id not in engines]
    if unknown:
        print(f"mutants: waivers of rows not in the table: {' '.join(unknown)}")
        return 1
    # a row that is neither killed, proved nor waived fails the run unless it is listed as
    # unresolved with its reason, which keeps it among the known issues
    unresolved = read_waivers(UNRESOLVED)
    failed = []
    for row, outcome in zip(rows, outcomes):
        if outcome in ("killed", "proved equivalent") or row["id"] in waived:
            if row["id"] in unresolved:
                print(f"mutants: {row['id']} is {outcome} now, take it off {UNRESOLVED.name}")
            continue
        if row["id"] in unresolved:
            print(f"mutants: {row['id']} {outcome}, unresolved (known issue): {unresolved[row['id']]}")
        else:
            failed.append(row["id"])
    if failed:
        print(f"mutants: not killed, proved or waived: {' '.join(failed)}")
    return 1 if failed else 0


def seek(args):
    """Try a row's unit benches from the cheapest, then the top-level cases from the shortest,
    and write the first test that kills it into the table. Rows are sought side by side."""
    rows = read_table()
    wanted = [row for row in rows if (row["id"] in args.ids if args.ids else not row["test"])]
    if not wanted:
        print("mutants: every row has a test")
        return 0
    runner = Runner(args)
    runner.build.mkdir(parents=True, exist_ok=True)

    # cases of the engines that the rows belong to, those given by --cases or --msm-cases, or
    # all of an engine's cases
    given = {"ntt": args.cases, "msm": args.msm_cases}
    engines = sorted({UNITS[row["unit"]].cases for row in wanted})
    keys = []
    for engine in [] if args.benches_only else engines:
        names = given[engine] or sorted(path.stem for path in
                                        (ROOT / CASE_SETS[engine][0]).glob("*.json"))
        keys += [f"{engine}:case:{name}" for name in names]
    benches = sorted({bench for row in wanted for bench in UNITS[row["unit"]].benches})
    broken = set(runner.prepare(benches + keys, True))
    cases = sorted((key for key in keys if key not in broken
                    and runner.case_seconds[key] <= args.max_seconds),
                   key=lambda key: runner.case_seconds[key])
    lock = threading.Lock()
    found = {}

    def one(row):
        tree, problem = make_tree(row, runner.build)
        if problem:
            print(f"mutants: {row['id']} {problem}", flush=True)
            return
        tests = [bench for bench in UNITS[row["unit"]].benches if bench not in broken]
        tests += [key for key in cases if case_of(key)[0] == UNITS[row["unit"]].cases]
        killer = next((test for test in tests
                       if runner.test(tree, test, tree / "seek" / test.replace(":", "-"))
                       == "killed"), None)
        if killer and case_of(killer):
            killer = "case:" + case_of(killer)[1]
        print(f"mutants: {row['id']} {row['file']}:{row['line']}: "
              f"{'killed by ' + killer if killer else 'survived every test tried'}", flush=True)
        if killer:
            shutil.rmtree(tree, ignore_errors=True)
            with lock:
                found[row["id"]] = killer
                for entry in rows:
                    entry["test"] = found.get(entry["id"], entry["test"])
                write_table(rows)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        list(pool.map(one, wanted))
    return 0 if len(found) == len(wanted) else 1


def main():
    parser = argparse.ArgumentParser(
        description="Plant deliberate one-line faults in copies of the RTL and measure the tests.",
        epilog="A row's test is a make target of a unit bench (test-mul-16), one top-level case "
               "(case:NAME, of the MSM engine for a row of an msm_ unit) or an equivalence proof "
               "of the copy against the unchanged tree (proof:NAME, set up by "
               "mutants/proofs/NAME.ys).")
    commands = parser.add_subparsers(dest="command", required=True)
    commands.add_parser("count", help="lines of logic, rows and the rows each unit should have")
    draw_parser = commands.add_parser("draw", help="draw lines of a unit with shuf and add rows")
    draw_parser.add_argument("unit", choices=sorted(UNITS))
    draw_parser.add_argument("count", type=int)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("--files", nargs="*", default=[], help="draw from these files only")
    due_parser = commands.add_parser(
        "draw-due", help=f"draw the rows still due, one for every {LINES_PER_ROW} lines of logic")
    due_parser.add_argument("units", nargs="*", help="units, all when none is named")
    due_parser.add_argument("--seed", type=int, default=1)
    follow_parser = commands.add_parser("follow",
                                        help="move rows to the line that now holds their old text")
    follow_parser.add_argument("--keep-gone", action="store_true")
    command_help = {
        "run": "apply each row to a copy of the tree and run its test",
        "seek": "find the narrowest test that kills each row without one",
    }
    for name in ("run", "seek"):
        sub = commands.add_parser(name, help=command_help[name])
        sub.add_argument("--build", default=str(ROOT / "build" / "mutants"))
        sub.add_argument("--jobs", type=int, default=2)
        sub.add_argument("--timeout", type=int, default=1200, help="seconds of one test")
        sub.add_argument("--sim-run", required=True,
                         help="run template of the NTT engine's top-level cases")
        sub.add_argument("--msm-sim-run", required=True,
                         help="run template of the MSM engine's top-level cases")
        sub.add_argument("--compile-error", required=True,
                         help="pattern of a compile error in a simulation log")
        sub.add_argument("--keep", action="store_true", help="keep the trees of finished rows")
        if name == "run":
            sub.add_argument("--ids", nargs="*", default=[])
        else:
            sub.add_argument("ids", nargs="*")
            sub.add_argument("--cases", nargs="*", default=[],
                             help="NTT cases to try, all when none is given")
            sub.add_argument("--msm-cases", nargs="*", default=[],
                             help="MSM cases to try, all when none is given")
            sub.add_argument("--benches-only", action="store_true",
                             help="try the unit benches alone, no top-level case")
            sub.add_argument("--max-seconds", type=float, default=120,
                             help="cases that ran longer unchanged are not tried")
    args = parser.parse_args()
    actions = {"count": count, "draw": draw, "draw-due": draw_due, "follow": follow, "run": run,
               "seek": seek}
    return actions[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
