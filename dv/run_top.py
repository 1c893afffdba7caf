#!/usr/bin/env python3

import argparse
import csv
import hashlib
import json
import os
import re
import resource
import shlex
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

RESULT_LINE = re.compile(r"^tb: (\d+) passed, (\d+) failed\s*$", re.MULTILINE)
FIGURE_LINE = re.compile(r"^(show|period|cycles) .*$", re.MULTILINE)


def parse_args():
    parser = argparse.ArgumentParser(description="Run top-level cases and count those that pass.")
    parser.add_argument("--cases", default="dv/tests/cases")
    parser.add_argument("--only", nargs="*", default=[], help="case names to run")
    parser.add_argument("--skip", nargs="*", default=[], help="case names to leave out")
    parser.add_argument("--out", required=True)
    parser.add_argument("--gen", default=shlex.quote(sys.executable)
                        + " dv/model/gen_case.py {case} {out}",
                        help="generator command template, with the fields {case}, {name} and {out}")
    parser.add_argument("--build", default="",
                        help="build command template, with the fields {params} and {build}")
    parser.add_argument("--builds", default="", help="folder of the builds (OUT/builds)")
    parser.add_argument("--run", required=True,
                        help="run command template, with the fields {params}, {build}, {seed}, "
                             "{script} and {max_cycles}")
    parser.add_argument("--macro-options", default="",
                        help="build options of a case whose build sets macros, which maps "
                             "the large RAMs to the register-file macro models")
    parser.add_argument("--error-line", default=None,
                        help="pattern of an error line in a run's log, which fails the case, for "
                             "a simulator that reports an error and goes on")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--max-cycles", type=int, default=2_000_000,
                        help="cycle watchdog of a case whose file sets no max_cycles")
    parser.add_argument("--timeout", type=int, default=900, help="CPU seconds per run, and a quarter of its wall-clock limit")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    return parser.parse_args()


def read_known(path):
    known = {}
    if Path(path).exists():
        for line in Path(path).read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            if not reason.strip():
                sys.exit(f"run_top: {path}: {name} has no reason")
            known[name] = reason.strip()
    return known


def expand(template, fields, params):
    words = []
    for word in shlex.split(template):
        if word == "{params}":
            words.extend(params)
        else:
            words.append(word.format(**fields))
    return words


def run_logged(command, log, timeout):
    """Run a command into a log file; return (exit code or None on time-out, text, CPU
    seconds)."""
    # A run stops after `timeout` seconds of CPU, so a loaded machine does not fail a
    # case. The wall-clock limit, four times longer, stops a run that waits on nothing.
    expired = []
    with open(log, "w") as handle:
        handle.write(" ".join(shlex.quote(word) for word in command) + "\n")
        handle.flush()
        process = subprocess.Popen(
            command, stdout=handle, stderr=subprocess.STDOUT,
            preexec_fn=lambda: resource.setrlimit(resource.RLIMIT_CPU, (timeout, timeout + 10)))
        timer = threading.Timer(4 * timeout, lambda: (expired.append(True), process.kill()))
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    if process.returncode in (-signal.SIGXCPU, -signal.SIGKILL) and cpu >= timeout:
        expired.append(True)
    code = None if expired else process.returncode
    return code, Path(log).read_text(errors="replace"), cpu


class Case:
    def __init__(self, path, out):
        self.name = path.stem
        self.path = path
        self.dir = out / "cases" / self.name
        self.script = None
        self.params = []
        self.key = ""
        self.verdict = None
        self.detail = ""
        self.figures = []
        self.seconds = 0.0
        self.cpu = 0.0
        case = json.loads(path.read_text())
        self.max_cycles = case.get("max_cycles")
        self.macros = bool(case.get("build", {}).get("macros", False))
        self.weight = int(case.get("build", {}).get("lanes", 1)) * int(
            case.get("build", {}).get("field_w", 32))


def generate(case, args):
    case.dir.mkdir(parents=True, exist_ok=True)
    fields = {"case": str(case.path), "name": case.name, "out": str(case.dir)}
    command = expand(args.gen, fields, [])
    code, _, _ = run_logged(command, case.dir / "gen.log", args.timeout)
    if code != 0:
        return f"generator failed ({'time-out' if code is None else code})"
    params_files = sorted(case.dir.glob("*.params"))
    if len(params_files) != 1:
        return f"expected one .params file, found {len(params_files)}"
    case.script = params_files[0].with_suffix("")
    if not case.script.exists():
        return f"no script beside {params_files[0].name}"
    for line in params_files[0].read_text().splitlines():
        line = line.strip()
        if not line:
            continue
        name, sep, value = line.partition("=")
        if not sep or not name.isidentifier():
            return f"unparsed line in {params_files[0].name}: {line}"
        case.params.append(f"-G{name}={value}")
    if case.macros:
        if not args.macro_options:
            return "the case builds with the macro models, and no --macro-options were given"
        case.params.extend(shlex.split(args.macro_options))
    case.key = hashlib.sha1(" ".join(sorted(case.params)).encode()).hexdigest()[:12]
    return ""


def sources_digest():
    digest = hashlib.sha1()
    for folder in ("rtl", "dv"):
        for path in sorted(Path(folder).rglob("*")):
            if path.suffix in (".sv", ".svh", ".v", ".f", ".vlt", ".cpp", ".h"):
                digest.update(path.as_posix().encode() + b"\0" + path.read_bytes())
    return digest.hexdigest()


def build(key, params, args, out, digest):
    folder = Path(args.builds or out / "builds") / key
    folder.mkdir(parents=True, exist_ok=True)
    if not args.build:
        return ""
    command = expand(args.build, {"build": str(folder)}, params)

    # a finished build of the same command and sources is used again, so targets that
    # share a folder share their builds
    stamp = folder / "build.done"
    text = " ".join(shlex.quote(word) for word in command) + "\n" + digest + "\n"
    if stamp.exists() and stamp.read_text() == text:
        print(f"build {key}: reused", flush=True)
        return ""
    stamp.unlink(missing_ok=True)
    start = time.monotonic()
    code, _, cpu = run_logged(command, folder / "build.log", args.timeout)
    print(f"build {key}: {time.monotonic() - start:.0f} s, {cpu:.0f} s of CPU", flush=True)
    if code != 0:
        return f"build failed ({'time-out' if code is None else code}), see {folder}/build.log"
    stamp.write_text(text)
    return ""


def simulate(case, args, out):
    fields = {
        "build": str(Path(args.builds or out / "builds") / case.key),
        "seed": str(args.seed),
        "script": str(case.script.resolve()),
        "max_cycles": str(case.max_cycles or args.max_cycles),
    }
    command = expand(args.run, fields, case.params)
    start = time.monotonic()
    code, text, case.cpu = run_logged(command, case.dir / "sim.log", args.timeout)
    case.seconds = time.monotonic() - start
    case.figures = [match.group(0) for match in FIGURE_LINE.finditer(text)]
    results = RESULT_LINE.findall(text)

    # the first line of the log is the command
    body = text.partition("\n")[2]
    errors = [match.group(0) for match in args.error_line.finditer(body)] if args.error_line else []
    error_summary = ""
    if errors:
        count = "1 error line" if len(errors) == 1 else f"{len(errors)} error lines"
        error_summary = f"{count}, the first: {errors[0].strip()}"
    if code is None:
        return "fail", (f"time-out after {case.seconds:.0f} s, {case.cpu:.0f} s of CPU "
                        f"(limits {args.timeout} s of CPU, {4 * args.timeout} s)")
    if not results:
        return "fail", f"no result line, exit {code}" + (f", {error_summary}" if errors else "")
    passed, failed = (int(x) for x in results[-1])
    summary = f"{passed} checks passed, {failed} failed"
    if errors:
        return "fail", f"{summary}, exit {code}, {error_summary}"
    if code != 0 or failed or passed == 0:
        return "fail", f"{summary}, exit {code}"
    return "pass", summary


def estimates(cases, out, default_cycles):
    """Expected run time of each case: its CPU time in the last run into the same folder,
    else its cycle watchdog weighed by lanes and field width."""
    last = {}
    table = out / "results.csv"
    if table.exists():
        for row in csv.DictReader(table.read_text().splitlines()):
            last[row["case"]] = float(row.get("cpu_seconds") or 0)
    return {case.name: (last.get(case.name, 0.0), (case.max_cycles or default_cycles) * case.weight)
            for case in cases}


def run_cases(cases, args, out):
    """Generate, build and run the cases on args.jobs workers. A case is built as soon as it
    is generated and runs as soon as its build is done, so no step waits for the whole set,
    and the longest cases go first at every step. Without a build step every run compiles
    its own design, so the runs of a parameter set do not wait for each other."""
    expected = estimates(cases, out, args.max_cycles)
    digest = sources_digest() if args.build else ""
    (out / "progress.csv").write_text("case,verdict,seconds,cpu_seconds\n")
    lock = threading.Condition()
    ready = []
    waiting = {}
    keys = {}
    busy = [0]
    errors = []

    # builds first, since each holds back a set of runs, then the longest case, whose
    # generation goes ahead of its run
    def rank(task):
        kind, item = task
        if kind == "build":
            return (1, max(expected[case.name] for case in waiting[item]), 0)
        return (0, expected[item.name], 1 if kind == "generate" else 0)

    def generated(case, problem):
        if problem:
            case.verdict, case.detail = "fail", problem
            return
        (Path(args.builds or out / "builds") / case.key).mkdir(parents=True, exist_ok=True)
        state = keys.get(case.key, None) if args.build else ""
        if state is None:
            keys[case.key] = "building"
            waiting[case.key] = [case]
            ready.append(("build", case.key))
        elif state == "building":
            waiting[case.key].append(case)
        elif state:
            case.verdict, case.detail = "fail", state
        else:
            ready.append(("run", case))

    def release(key, problem):
        keys[key] = problem
        for case in waiting.pop(key, []):
            if problem:
                case.verdict, case.detail = "fail", problem
            else:
                ready.append(("run", case))

    def worker():
        while True:
            with lock:
                while not ready and busy[0]:
                    lock.wait()
                if not ready:
                    lock.notify_all()
                    return
                task = max(ready, key=rank)
                ready.remove(task)
                busy[0] += 1
            kind, item = task
            try:
                if kind == "generate":
                    result = generate(item, args)
                elif kind == "build":
                    result = build(item, waiting[item][0].params, args, out, digest)
                else:
                    result = simulate(item, args, out)
            except BaseException as error:
                # the other workers stop taking tasks, and the error is raised once they end
                with lock:
                    errors.append(error)
                    ready.clear()
                    busy[0] -= 1
                    lock.notify_all()
                return
            with lock:
                busy[0] -= 1
                if errors:
                    lock.notify_all()
                    return
                if kind == "generate":
                    generated(item, result)
                elif kind == "build":
                    release(item, result)
                else:
                    item.verdict, item.detail = result
                    with open(out / "progress.csv", "a", newline="") as handle:
                        csv.writer(handle, lineterminator="\n").writerow(
                            [item.name, item.verdict, f"{item.seconds:.1f}", f"{item.cpu:.1f}"])
                lock.notify_all()

    ready.extend(("generate", case) for case in cases)
    threads = [threading.Thread(target=worker) for _ in range(args.jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    if errors:
        raise errors[0]


def main():
    args = parse_args()
    if args.error_line is not None:
        if not args.error_line.strip():
            sys.exit("run_top: --error-line is empty")
        args.error_line = re.compile(args.error_line + ".*$", re.MULTILINE)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    known = read_known(args.known)

    paths = sorted(Path(args.cases).glob("*.json"))
    if args.only:
        wanted = set(args.only)
        paths = [p for p in paths if p.stem in wanted]
        missing = wanted - {p.stem for p in paths}
        if missing:
            sys.exit(f"run_top: no such case: {' '.join(sorted(missing))}")
    unknown = set(args.skip) - {p.stem for p in paths}
    if unknown:
        sys.exit(f"run_top: no such case to skip: {' '.join(sorted(unknown))}")
    paths = [p for p in paths if p.stem not in set(args.skip)]
    if not paths:
        sys.exit(f"run_top: no cases in {args.cases}")
    cases = [Case(p, out) for p in paths]
    run_cases(cases, args, out)

    passed = failed = 0
    unexpected = []
    for case in cases:
        tag = case.verdict
        if case.name in known:
            tag = "known-fail" if case.verdict == "fail" else "pass, listed as known failure"
        print(f"{case.name}: {tag}: {case.detail} ({case.seconds:.0f} s, {case.cpu:.0f} s of CPU)")
        for figure in case.figures:
            print(f"  {figure}")
        if case.verdict == "pass":
            passed += 1
        else:
            failed += 1
            if case.name not in known:
                unexpected.append(case.name)
    with open(out / "results.csv", "w", newline="") as handle:
        writer = csv.writer(handle, lineterminator="\n")
        writer.writerow(["case", "verdict", "seconds", "cpu_seconds", "detail"])
        for case in cases:
            writer.writerow([case.name, case.verdict, f"{case.seconds:.1f}", f"{case.cpu:.1f}",
                             case.detail])
    longest = max(cases, key=lambda c: c.seconds)
    print(f"run_top: {sum(c.cpu for c in cases):.0f} s of CPU in the runs, the longest "
          f"{longest.name} at {longest.seconds:.0f} s")
    print(f"test: {passed} passed, {failed} failed")
    if unexpected:
        print(f"run_top: failures not in {args.known}: {' '.join(unexpected)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
