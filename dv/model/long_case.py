#!/usr/bin/env python3

import json
import os
import random
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import bnt_model as bm  # noqa: E402

GOLDEN = 0x9E3779B97F4A7C15
FULL_MASK = (1 << 512) - 1
RING_BASE = 0x100000
RING_SIZE = 4
SMALL_SRC = 0x200000
SMALL_DST = 0x201000
BIG_SRC = 0x40000000
BIG_DST = 0x80000000
CHUNK = 1 << 16
PERF_SCALE_OPS_LO = 0x078


def splitmix(states):
    mixed = states + np.uint64(GOLDEN)
    mixed = (mixed ^ (mixed >> np.uint64(30))) * np.uint64(0xBF58476D1CE4E5B9)
    mixed = (mixed ^ (mixed >> np.uint64(27))) * np.uint64(0x94D049BB133111EB)
    return mixed ^ (mixed >> np.uint64(31))


def seeded_elements(seed, first, count, fld):
    """Elements first to first + count - 1 of the testbench's seeded sequence."""
    index = np.arange(first, first + count, dtype=np.uint64) & np.uint64((1 << 30) - 1)
    states = (np.uint64(seed) << np.uint64(32)) | (index[:, None] << np.uint64(2)) | np.arange(4, dtype=np.uint64)
    with np.errstate(over="ignore"):
        words = splitmix(states)
    raw = words.astype("<u8").tobytes()
    mask = (1 << fld.width) - 1
    return [(int.from_bytes(raw[32 * i : 32 * i + 32], "little") & mask) % fld.p for i in range(count)]


def evaluate(seed, n, fld, points):
    """sum_i x[i] * point^i for every point, by Horner's rule from the top element down."""
    p = fld.p
    totals = [0] * len(points)
    for first in range((n - 1) // CHUNK * CHUNK, -1, -CHUNK):
        values = seeded_elements(seed, first, min(CHUNK, n - first), fld)
        for position, point in enumerate(points):
            total = totals[position]
            for value in reversed(values):
                total = (total * point + value) % p
            totals[position] = total
    return totals


def evaluate_reversed(values, fld, point):
    """sum_k values[rev(k)] * point^k, the sum of an inverse job that reads X[k] at element rev(k)."""
    p = fld.p
    n = len(values)
    bits = n.bit_length() - 1
    table = bm.bit_reverse_table(bits)
    total = 0
    power = 1
    for k in range(n):
        total += values[table[k]] * power
        power = power * point % p
    return total % p


def inverse_samples(seed, n, fld, w, g, picks, layout):
    """Elements picks of the inverse job with root w and generator g on the seeded source."""
    p = fld.p
    if layout:
        values = seeded_elements(seed, 0, n, fld)
        sums = [evaluate_reversed(values, fld, pow(w, i, p)) for i in picks]
    else:
        sums = evaluate(seed, n, fld, [pow(w, i, p) for i in picks])
    n_inv = pow(n, -1, p)
    return [n_inv * pow(g, i, p) * total % p for i, total in zip(picks, sums)]


def beat_hex(value):
    return "%0128x" % value


class LongCase:
    """Scenario script of a long run whose vectors are too large for a script.

    The testbench fills the source from a seed (the "fill" command) and compares the result of a
    round trip with the same seeded sequence ("checkfill"). Sampled outputs of the main job are
    checked against a direct evaluation of the sums in Python integers.

    A case is a JSON object:

      build        lanes, log_onchip, field_w, optional modulus (hex)
      config       memory behaviour [rd_latency, wr_latency, stall_pct, reorder, seed]
      seed         seed of the source vector
      log_n        size of the main job
      job          the main job, {"type": "forward" | "inverse", "layout", "coset"} (default a
                   forward job with LAYOUT 1 and COSET 0)
      small_job    run an N=2 job first (default false)
      round_trip   run the opposite job in place and check the round trip (default false, also
                   read from "inverse")
      samples      number of sampled outputs (default 4, of which indices 0, 1 and N-1 come first)
      perf         print the performance counters after the main job (default false)
      min_utilization  lane utilization of the main job in percent, checked when given
      wait_cycles  time-out of every wait
      reference    "check" compares the whole output of an inverse main job with the file that
                   the reference program writes, and "source" loads that file, the inverse of
                   the seeded source, as the source of a forward main job run in place and
                   checks the result against the seeded source (layout 0 only)
    """

    def __init__(self, case, name, program=None, outdir="."):
        self.case = case
        self.name = name
        build = case["build"]
        modulus = int(build["modulus"], 16) if "modulus" in build else bm.MODULI[build["field_w"]]
        self.fld = bm.Field(build["field_w"], modulus)
        self.lanes = build["lanes"]
        self.log_onchip = build["log_onchip"]
        self.max_log_n = min(24, self.fld.adicity, 3 * self.log_onchip - 6)
        self.wait = case.get("wait_cycles", 400000)
        self.lines = []
        self.descriptors = []
        self.mem = bm.Memory()
        self.program = program
        self.reference_path = os.path.abspath(os.path.join(outdir, name + ".hex"))

    def write_reference(self, log_n, w, g):
        """Inverse transform of the seeded source by the reference program, root w and
        generator g in plain form."""
        if not self.program:
            raise SystemExit("long_case: the case needs --reference PROGRAM")
        command = [self.program, "%x" % self.fld.p, str(self.fld.width), str(log_n), str(self.case["seed"]),
                   "%x" % w, "%x" % g, self.reference_path]
        subprocess.run(command, check=True)

    def emit(self, *tokens):
        self.lines.append(" ".join(str(t) for t in tokens))

    def slot_check(self, addr, value):
        base = addr & ~(bm.BEAT_BYTES - 1)
        shift = 8 * (addr - base)
        self.emit("check", "%x" % base, beat_hex(value << shift), beat_hex(bm.SLOT_MASK << shift))

    def descriptor(self, opcode, log_n, src, dst, layout, coset=0):
        n = 1 << log_n
        w = self.fld.root_of_unity(n)
        g = self.fld.nonresidue() if coset else 1
        if opcode == bm.OP_INVERSE:
            w = self.fld.inverse(w)
            g = self.fld.inverse(g)
        desc = bm.Descriptor(opcode=opcode, log_n=log_n, layout=layout, coset=coset, src=src, dst=dst,
                             root=self.fld.to_mont(w), coset_gen=self.fld.to_mont(g) if coset else 0)
        self.descriptors.append(desc)
        return desc, w, g

    def run_job(self, label, desc):
        index = len(self.descriptors) - 1
        addr = RING_BASE + bm.DESC_BYTES * index
        self.emit("apbw", "%x" % bm.REG_RING_HEAD, "%x" % (index + 1))
        self.emit("cycles", "%s_queued" % label)
        self.emit("statwait", index + 1, self.wait)
        self.emit("cycles", "%s_done" % label)
        self.emit("poll", "%x" % bm.REG_STATUS, "0", "1", self.wait)
        self.emit("show", "%x" % bm.REG_LAST_STATUS, "%s_status" % label)
        self.emit("apbr", "%x" % bm.REG_LAST_STATUS, "%x" % bm.DONE, "ffffffff")
        desc.status = bm.DONE
        image = int.from_bytes(desc.pack(), "little")
        self.emit("check", "%x" % addr, beat_hex(image & FULL_MASK), beat_hex(FULL_MASK))
        self.emit("check", "%x" % (addr + 64), beat_hex(image >> 512), beat_hex(FULL_MASK))

    def generate(self):
        case = self.case
        fld = self.fld
        seed = case["seed"]
        log_n = case["log_n"]
        n = 1 << log_n
        length = bm.SLOT_BYTES * n
        rng = random.Random(seed)

        reference = case.get("reference")
        main = case.get("job", {})
        kind = main.get("type", "forward")
        opcode = bm.OP_INVERSE if kind == "inverse" else bm.OP_FORWARD
        layout = main.get("layout", 1)
        coset = main.get("coset", 0)
        if reference not in (None, "check", "source"):
            raise SystemExit("long_case: reference must be check or source")
        if reference and (layout or opcode != (bm.OP_INVERSE if reference == "check" else bm.OP_FORWARD)):
            raise SystemExit("long_case: a reference check needs an inverse job, and a reference source "
                             "a forward job, in layout 0")
        from_reference = reference == "source"

        self.emit("config", *case["config"])
        if not from_reference:
            self.emit("region", "%x" % BIG_SRC, "%x" % length)
        self.emit("region", "%x" % BIG_DST, "%x" % length)
        if not from_reference:
            self.emit("fill", "%x" % BIG_SRC, n, seed)
            self.emit("# the seeded sequence agrees with the generator")
            for index, value in zip(range(4), seeded_elements(seed, 0, 4, fld)):
                self.slot_check(BIG_SRC + bm.SLOT_BYTES * index, value)
            for index in (n // 2, n - 1):
                self.slot_check(BIG_SRC + bm.SLOT_BYTES * index, seeded_elements(seed, index, 1, fld)[0])

        caps = self.lanes | self.log_onchip << 8 | self.max_log_n << 16
        self.emit("apbr", "%x" % bm.REG_CAPS, "%x" % caps, "ffffffff")
        self.emit("apbw", "%x" % bm.REG_RING_BASE_LO, "%x" % (RING_BASE & 0xFFFFFFFF))
        self.emit("apbw", "%x" % bm.REG_RING_BASE_HI, "%x" % (RING_BASE >> 32))
        self.emit("apbw", "%x" % bm.REG_RING_SIZE, "%x" % RING_SIZE)
        self.emit("apbw", "%x" % bm.REG_CTRL, "1")

        if case.get("small_job"):
            small = [rng.randrange(fld.p) for _ in range(2)]
            self.mem.write_vector(SMALL_SRC, small)
            desc, w, _ = self.descriptor(bm.OP_FORWARD, 1, SMALL_SRC, SMALL_DST, 0)
            self.run_job("small", desc)
            for index, value in enumerate(bm.forward(fld, small, w)):
                self.slot_check(SMALL_DST + bm.SLOT_BYTES * index, value)

        count = case.get("samples", 4)
        picks = [0, 1, n - 1][:count]
        while len(picks) < count:
            k = rng.randrange(n)
            if k not in picks:
                picks.append(k)
        p = fld.p

        source = BIG_DST if from_reference else BIG_SRC
        desc, w, g = self.descriptor(opcode, log_n, source, BIG_DST, layout, coset)
        if from_reference:
            w_inv, g_inv = fld.inverse(w), fld.inverse(g)
            self.write_reference(log_n, w_inv, g_inv)
            self.emit("loadfile", "%x" % BIG_DST, n, self.reference_path)
            self.emit("# the loaded inverse of the seeded source agrees with direct evaluation")
            for place, value in zip(picks, inverse_samples(seed, n, fld, w_inv, g_inv, picks, 0)):
                self.slot_check(BIG_DST + bm.SLOT_BYTES * place, value)
        if case.get("perf"):
            self.emit("apbw", "%x" % bm.REG_PERF_CTRL, "1")
        self.run_job(kind, desc)
        if case.get("perf"):
            self.emit("show64", "%x" % bm.REG_PERF_CYCLES_LO, "perf_cycles")
            self.emit("show64", "%x" % bm.REG_PERF_LANE_OPS_LO, "perf_lane_ops")
            self.emit("show64", "%x" % PERF_SCALE_OPS_LO, "perf_scale_ops")
        if "min_utilization" in case:
            self.emit("utilization", case["min_utilization"])

        if from_reference:
            self.emit("# the forward job returns the seeded source")
            self.emit("checkfill", "%x" % BIG_DST, n, seed)
            self.emit("end")
            return
        if opcode == bm.OP_FORWARD:
            outputs = evaluate(seed, n, fld, [g * pow(w, k, p) % p for k in picks])
            self.emit("# sampled outputs, X[k] at element %s" % ("rev(k)" if layout else "k"))
            places = [bm.bit_reverse(k, log_n) if layout else k for k in picks]
        else:
            outputs = inverse_samples(seed, n, fld, w, g, picks, layout)
            self.emit("# sampled outputs, x[i] at element i")
            places = picks
        for place, value in zip(places, outputs):
            self.slot_check(BIG_DST + bm.SLOT_BYTES * place, value)
        if reference == "check":
            self.write_reference(log_n, w, g)
            self.emit("# every output against the reference program")
            self.emit("checkfile", "%x" % BIG_DST, n, self.reference_path)

        if case.get("round_trip", case.get("inverse")):
            opposite = bm.OP_FORWARD if opcode == bm.OP_INVERSE else bm.OP_INVERSE
            desc, _, _ = self.descriptor(opposite, log_n, BIG_DST, BIG_DST, layout, coset)
            self.run_job("forward" if opposite == bm.OP_FORWARD else "inverse", desc)
            self.emit("checkfill", "%x" % BIG_DST, n, seed)
        self.emit("checkfill", "%x" % BIG_SRC, n, seed)
        self.emit("end")

    def preload(self):
        lines = []
        for index, desc in enumerate(self.descriptors):
            desc.status = 0
            self.mem.write_bytes(RING_BASE + bm.DESC_BYTES * index, desc.pack())
        for base in sorted(self.mem.beats):
            lines.append("mem %x %s" % (base, beat_hex(self.mem.beats[base])))
        return lines

    def script(self):
        head = ["# %s" % self.name]
        if "description" in self.case:
            head.append("# " + self.case["description"])
        body = self.lines
        return "\n".join(head + body[:1] + self.preload() + body[1:]) + "\n"

    def params(self):
        build = self.case["build"]
        return "LANES=%d\nLOG_ONCHIP=%d\nFIELD_W=%d\nMODULUS=256'h%064x\n" % (
            build["lanes"], build["log_onchip"], build["field_w"], self.fld.p)


USAGE = ("usage: long_case.py [--reference PROGRAM] CASE.json OUTDIR   writes OUTDIR/NAME.script and "
         "NAME.script.params, and with a reference OUTDIR/NAME.hex\n")


def main(argv):
    program = None
    if len(argv) == 5 and argv[1] == "--reference":
        program = os.path.abspath(argv[2])
        argv = argv[:1] + argv[3:]
    if len(argv) != 3:
        sys.stderr.write(USAGE)
        return 2
    path, outdir = argv[1], argv[2]
    name = os.path.splitext(os.path.basename(path))[0]
    with open(path) as handle:
        case = json.load(handle)
    os.makedirs(outdir, exist_ok=True)
    generator = LongCase(case, name, program, outdir)
    generator.generate()
    os.makedirs(outdir, exist_ok=True)
    script_path = os.path.join(outdir, name + ".script")
    with open(script_path, "w") as handle:
        handle.write(generator.script())
    with open(script_path + ".params", "w") as handle:
        handle.write(generator.params())
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
