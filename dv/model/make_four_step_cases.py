#!/usr/bin/env python3

import json
import os

import bnt_model as bm

OUT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
RING = {"base": "100000", "size": 32}
PAGE = 0x1000


# the case files are generated, so change the tables here and run the script again
def write(name, case):
    case = dict(case, generated_by="dv/model/make_four_step_cases.py")
    with open(os.path.join(OUT, name + ".json"), "w") as handle:
        json.dump(case, handle, indent=1)
        handle.write("\n")


class Buffers:
    """Buffers placed one after another on 4 KiB pages from 0x200000."""

    def __init__(self, base=0x200000):
        self.next = base
        self.table = {}

    def add(self, name, n, fill=None, values=None):
        size = (bm.SLOT_BYTES * n + PAGE - 1) // PAGE * PAGE
        entry = {"addr": "%x" % self.next, "n": n}
        if fill:
            entry["fill"] = fill
        if values:
            entry["set"] = values
        self.table[name] = entry
        self.next += size
        return name


def build(lanes, log_onchip, field_w):
    return {"lanes": lanes, "log_onchip": log_onchip, "field_w": field_w}


def max_log_n(spec):
    return bm.default_max_log_n(spec["log_onchip"], bm.two_adicity(bm.MODULI[spec["field_w"]] - 1))


def job(kind, log_n, src, dst, expect="DONE", **extra):
    entry = {"type": kind, "log_n": log_n, "layout": 1, "src": src, "dst": dst, "expect": expect}
    entry.update(extra)
    return entry


def cycle_budget(spec, sizes, jobs_per_size):
    """Twice the sum of the butterfly cycles and two bus cycles per element and pass."""
    total = 0
    for log_n in sizes:
        n = 1 << log_n
        total += jobs_per_size * (n // 2 * log_n // spec["lanes"] + 2 * n * bm.passes(log_n, spec["log_onchip"]))
    return 2 * total + 100000


# forward, inverse and round trip at each size of a build
SIZE_BUILDS = [
    ("fs_o4_w16_l1", build(1, 4, 16), [5, 6], [20, 10, 10, 1, 201]),
    ("fs_o5_w32_l2", build(2, 5, 32), [6, 7, 8, 9], [60, 20, 20, 1, 202]),
    ("fs_o6_w16_l4", build(4, 6, 16), [7, 9, 10, 12], [150, 20, 20, 1, 203]),
    ("fs_o8_w32_l1", build(1, 8, 32), [9, 13, 14], [30, 30, 15, 1, 204]),
    ("fs_o8_w16_l4", build(4, 8, 16), [9, 12], [10, 5, 25, 1, 205]),
]


def size_case(name, spec, sizes, config, values=None):
    limit = max_log_n(spec)
    buffers = Buffers()
    steps = [{"op": "apbr", "offset": "4", "comment": "CAPS with MAX_LOG_N %d" % limit}]
    equal = []
    for log_n in sizes:
        n = 1 << log_n
        placed = [[index if index >= 0 else n + index, value] for index, value in values] if values else None
        source = buffers.add("x%d" % log_n, n, "random", placed)
        spectrum_source = buffers.add("y%d" % log_n, n, "random", placed)
        spectrum = buffers.add("f%d" % log_n, n)
        back = buffers.add("r%d" % log_n, n)
        inverse = buffers.add("i%d" % log_n, n)
        steps.append({"op": "jobs", "comment": "2^%d points, %d passes" % (log_n, bm.passes(log_n, spec["log_onchip"])), "jobs": [
            job("forward", log_n, source, spectrum),
            job("inverse", log_n, spectrum, back),
            job("inverse", log_n, spectrum_source, inverse)]})
        equal.append([source, back])
    above = buffers.add("above", 1 << (limit + 1) if limit < 14 else 2)
    steps.append({"op": "jobs", "comment": "LOG_N above MAX_LOG_N", "jobs": [
        job("forward", limit + 1, "x%d" % sizes[-1], above, "BAD_DESC", root="1")]})
    description = ("four-step transforms of 2^%s points (two passes up to 2^%d, MAX_LOG_N %d): a forward job, the "
                   "inverse of its result and an inverse of other data at each size, then a job above MAX_LOG_N"
                   % (", 2^".join(str(s) for s in sizes), 2 * spec["log_onchip"] - 3, limit))
    if values:
        description += "; both sources hold %s" % ", ".join("%s at %d" % (value, index) for index, value in values)
    budget = cycle_budget(spec, sizes, 3)
    write(name, {"description": description, "build": spec, "seed": config[4], "config": config, "ring": RING,
                 "wait_cycles": budget, "max_cycles": max(2000000, 2 * budget),
                 "buffers": buffers.table, "steps": steps, "expect_equal": equal})


for name, spec, sizes, config in SIZE_BUILDS:
    size_case(name, spec, sizes, config)

# LOG_ONCHIP 7, 9, 10 and 11 at small fields, where the two-adicity 12 of the 16-bit prime caps MAX_LOG_N
OPERANDS = [(0, "zero"), (1, "one"), (2, "pm1"), (-2, "zero"), (-1, "pm1")]
SWEEP_BUILDS = [
    ("fs_o7_w16_l4", build(4, 7, 16), [8, 11, 12], [150, 20, 20, 1, 271], None),
    ("fs_o9_w64_l2", build(2, 9, 64), [10, 15, 16], [100, 20, 20, 1, 272], OPERANDS),
    ("fs_o10_w32_l1", build(1, 10, 32), [11, 14], [60, 20, 15, 1, 273], None),
    ("fs_o11_w16_l2", build(2, 11, 16), [12], [150, 30, 20, 1, 274], None),
    ("fs_o11_w64_l4", build(4, 11, 64), [12, 13], [150, 20, 20, 1, 275], OPERANDS),
    ("fs_o10_w32_l4_3p", build(4, 10, 32), [18], [150, 20, 20, 1, 276], None),
]

for name, spec, sizes, config, values in SWEEP_BUILDS:
    size_case(name, spec, sizes, config, values)

# full build
for log_n, config in ((13, [150, 20, 20, 1, 211]), (16, [150, 20, 20, 1, 212])):
    spec = build(4, 12, 256)
    n = 1 << log_n
    buffers = Buffers(0x400000)
    source = buffers.add("x", n, "random", [[0, "pm1"], [2, "one"], [3, "zero"]])
    spectrum = buffers.add("f", n)
    back = buffers.add("r", n)
    jobs = [job("forward", log_n, source, spectrum), job("inverse", log_n, spectrum, back)]
    if log_n == 13:
        jobs.append(job("inverse", log_n, buffers.add("y", n, "random"), buffers.add("i", n)))
    budget = cycle_budget(spec, [log_n], len(jobs))
    write("fs_full_2p%d" % log_n, {
        "description": "2^%d-point forward and inverse four-step transforms in the full build, the inverse returning "
                       "the forward job's input" % log_n,
        "build": spec, "seed": config[4], "config": config, "ring": RING,
        "wait_cycles": budget, "max_cycles": max(2000000, 2 * budget), "buffers": buffers.table,
        "steps": [{"op": "apbr", "offset": "4"}, {"op": "jobs", "jobs": jobs}], "expect_equal": [[source, back]]})

# descriptor rules of four-step jobs
spec = build(2, 5, 32)
buffers = Buffers()
for name, n, fill in (("a", 64, "random"), ("b", 128, "random"), ("big", 256, "random"), ("s", 64, "random")):
    buffers.add(name, n, fill)
for index in range(14):
    buffers.add("d%d" % index, 64)
for index in range(6):
    buffers.add("ok%d" % index, 128)
buffers.add("in_place", 128, "random")
buffers.add("copy_source", 128, "random")
buffers.add("copy", 128)
bad_jobs = [
    job("forward", 6, "a", "d0", "BAD_DESC", layout=0, src_offset=64),
    job("inverse", 7, "b", "d1", "BAD_DESC", layout=0, dst_offset=128),
    job("forward", 6, "a", "d2", "BAD_DESC", coset=1, coset_gen="plus_p"),
    job("inverse", 6, "a", "d3", "BAD_DESC", coset=1, coset_gen="high"),
    job("pointwise", 6, "a", "d4", "BAD_DESC", src2="d4", src2_offset=64),
    job("forward", 6, "a", "d5", "BAD_DESC", src_offset=64),
    job("forward", 6, "a", "d6", "BAD_DESC", dst_offset=128),
    job("forward", 6, "big", "big", "BAD_DESC", dst_offset=1024),
    job("inverse", 6, "big", "big", "BAD_DESC", src_offset=1792),
    job("forward", 6, "big", "big", "BAD_DESC", src_offset=4096, dst_offset=6144 - 256),
    job("forward", 10, "big", "d7", "BAD_DESC", root="1"),
    job("forward", 6, "a", "d8", "BAD_DESC", layout=0, dst_offset=64, root="half"),
    job("forward", 7, "b", "d9", "BAD_DESC", src_offset=192, root="plus_p"),
]
good_jobs = [
    job("forward", 6, "a", "ok0", src_offset=0, dst_offset=256),
    job("inverse", 5, "s", "d10", src_offset=64, dst_offset=64, layout=0),
    job("forward", 5, "big", "big", src_offset=64, dst_offset=512),
    job("forward", 6, "big", "big", src_offset=4096, dst_offset=6144),
    job("forward", 7, "in_place", "in_place"),
    job("forward", 7, "copy_source", "copy"),
    job("inverse", 7, "copy", "copy"),
    job("forward", 6, "a", "ok1", layout=0, dst_offset=256),
    job("inverse", 6, "big", "ok2", coset=1, coset_gen="inverse", src_offset=256),
    job("pointwise", 6, "big", "ok3", src_offset=64, src2="big", src2_offset=4096 + 64, dst_offset=64),
]
write("fs_bad_desc", {
    "description": "four-step descriptors broken by 64-byte alignment (also with LAYOUT 0), a coset generator not "
                   "below p, a second source of a pointwise job above the scratchpad size partly over its destination, "
                   "partial source and destination overlap, LOG_N above MAX_LOG_N, and with a bad root as well "
                   "(destinations untouched); then resident jobs that keep the 64-byte and overlap rules, an adjacent "
                   "four-step job, four-step jobs with equal source and destination starts, which run in place, and "
                   "LAYOUT 0, coset and pointwise jobs above the scratchpad size that keep the rules",
    "build": spec, "seed": 221, "config": [40, 20, 20, 1, 221], "ring": RING, "wait_cycles": 400000,
    "buffers": buffers.table,
    "steps": [{"op": "jobs", "jobs": bad_jobs[:7]}, {"op": "jobs", "jobs": bad_jobs[7:]},
              {"op": "jobs", "jobs": good_jobs[:4]}, {"op": "jobs", "jobs": good_jobs[4:]}],
    "expect_equal": [["copy_source", "copy"]]})

# ordering with resident jobs
spec = build(2, 6, 16)
buffers = Buffers()
for name, n, fill in (("a", 64, "random"), ("b", 64, None), ("c", 256, "random"), ("d", 256, "random"),
                      ("e", 64, "random"), ("g", 64, None), ("h", 64, "random"), ("k", 256, None),
                      ("z", 64, None), ("m", 64, None), ("u", 512, "random"), ("v", 512, None), ("w", 64, "random")):
    buffers.add(name, n, fill)
write("fs_ordering", {
    "description": "four-step jobs queued between resident jobs that produce their source, read and overwrite their "
                   "destination and overwrite their source, which is correct only if each four-step job runs alone",
    "build": spec, "seed": 231, "config": [60, 30, 20, 1, 231], "ring": RING, "wait_cycles": 600000,
    "buffers": buffers.table,
    "steps": [
        {"op": "jobs", "jobs": [
            job("forward", 6, "d", "z", layout=0),
            job("forward", 6, "a", "b", layout=0),
            job("inverse", 6, "b", "c", layout=0, dst_offset=2048),
            job("forward", 8, "c", "d"),
            job("forward", 6, "e", "c", layout=0),
            job("inverse", 6, "d", "g", layout=0, src_offset=4096),
            job("forward", 6, "h", "d", layout=0, dst_offset=1024),
            job("inverse", 8, "d", "k"),
            job("forward", 6, "k", "m", layout=0)]},
        {"op": "jobs", "wait": False, "jobs": [job("forward", 9, "u", "v")]},
        {"op": "jobs", "jobs": [job("inverse", 6, "w", "w", layout=0)]}]})

# non-canonical sources
spec = build(4, 6, 16)
buffers = Buffers()
sources = [
    ("s0", 8, [[255, "p"]]),
    ("s1", 8, [[128, "p"], [8, "high"]]),
    ("s2", 8, [[128, "max"], [56, "p+1"]]),
    ("s3", 10, [[1023, "high"]]),
    ("s4", 10, [[512, "p"], [8, "p"], [1016, "max"]]),
    ("s5", 12, [[2048, "p+1"], [64, "p"], [4095, "p"]]),
]
jobs = []
for name, log_n, values in sources:
    buffers.add(name, 1 << log_n, "random", values)
    buffers.add("d" + name[1:], 1 << log_n)
    jobs.append(job("forward" if log_n != 10 else "inverse", log_n, name, "d" + name[1:], "NON_CANONICAL"))
buffers.add("clean", 256, "random")
buffers.add("dclean", 256)
buffers.add("small", 64, "random")
buffers.add("dsmall", 64)
write("fs_non_canonical", {
    "description": "four-step jobs whose source holds a non-canonical element at the last index, or at a low index "
                   "in a later column tile and a higher index in the first column tile, so the lowest index over the "
                   "whole source must be reported; a four-step and a resident job then run normally",
    "build": spec, "seed": 241, "config": [150, 20, 20, 1, 241], "ring": RING, "wait_cycles": 600000,
    "buffers": buffers.table,
    "steps": [{"op": "jobs", "jobs": jobs[:3]}, {"op": "jobs", "jobs": jobs[3:]},
              {"op": "jobs", "jobs": [job("forward", 8, "clean", "dclean"), job("inverse", 6, "small", "dsmall", layout=0)]}]})

# bad roots
spec = build(1, 5, 32)
buffers = Buffers()
buffers.add("a", 256, "random")
buffers.add("n", 256, "random", [[5, "p"]])
roots = ["half", "double", "plus_p", "one", "high", "top", "max"]
for index in range(len(roots) + 2):
    buffers.add("d%d" % index, 256)
jobs = [job("forward" if index % 2 == 0 else "inverse", 7, "a", "d%d" % index, "BAD_ROOT", root=root)
        for index, root in enumerate(roots)]
jobs.append(job("forward", 8, "n", "d%d" % len(roots), "BAD_ROOT", root="half"))
write("fs_bad_root", {
    "description": "four-step jobs with roots of the wrong order, not below p, with bits at and above FIELD_W, and one "
                   "with a non-canonical source as well, each ending as BAD_ROOT with its destination untouched, then a "
                   "good job",
    "build": spec, "seed": 251, "config": [30, 20, 10, 1, 251], "ring": RING, "wait_cycles": 400000,
    "buffers": buffers.table,
    "steps": [{"op": "jobs", "jobs": jobs[:4]}, {"op": "jobs", "jobs": jobs[4:]},
              {"op": "jobs", "jobs": [job("forward", 8, "a", "d%d" % (len(roots) + 1), root_power=3)]}]})

# bad root with a read error on the first source beat
spec = build(4, 7, 16)
buffers = Buffers()
buffers.add("a", 256, "random")
for index in range(4):
    buffers.add("d%d" % index, 256)
write("fs_bad_root_read_error", {
    "description": "four-step jobs with a bad root whose source returns SLVERR on its first beat end as BAD_ROOT "
                   "with the destination untouched and ERR_ADDR 0, and the same job with a good root then ends as "
                   "AXI_ERROR; after the error is cleared the job completes and its inverse returns the source",
    "build": spec, "seed": 281, "config": [150, 20, 20, 1, 281], "ring": RING, "wait_cycles": 400000,
    "buffers": buffers.table,
    "steps": [
        {"op": "err", "buffer": "a", "element": 0, "kind": "r", "resp": 2},
        {"op": "jobs", "jobs": [job("forward", 8, "a", "d0", "BAD_ROOT", root="half")]},
        {"op": "jobs", "jobs": [job("inverse", 8, "a", "d1", "BAD_ROOT", root="plus_p"),
                                job("forward", 8, "a", "d1", "AXI_ERROR")]},
        {"op": "errclear"},
        {"op": "jobs", "jobs": [job("forward", 8, "a", "d2"), job("inverse", 8, "d2", "d3")]}],
    "expect_equal": [["a", "d3"]]})

# performance of one 2^20-point job
spec = dict(build(4, 12, 32), modulus="7f000001")
buffers = Buffers(0x1000000)
buffers.add("x", 1 << 20, "random")
buffers.add("f", 1 << 20, "none")
perf_wait = 12_000_000
min_utilization = 85
write("fs_perf_2p20", {
    "description": "one 2^20-point forward four-step job alone with four lanes, a read latency of 150 cycles and 20%% "
                   "ready stalls, checked against the model and against a lane utilization of at least %d%%; the "
                   "width is reduced to 32 bits (modulus 0x7f000001, two-adicity 24) to keep the run short, which "
                   "leaves the figures unchanged because the schedule does not depend on FIELD_W" % min_utilization,
    "build": spec, "seed": 261, "config": [150, 20, 20, 1, 261], "ring": RING,
    "wait_cycles": perf_wait, "max_cycles": perf_wait + 2_000_000, "final_check": False,
    "buffers": buffers.table,
    "steps": [
        {"op": "apbw", "offset": "74", "value": "1"},
        {"op": "cycles", "label": "start"},
        {"op": "jobs", "wait": False, "jobs": [job("forward", 20, "x", "f")]},
        {"op": "statwait"},
        {"op": "cycles", "label": "done"},
        {"op": "show", "offset": "60", "label": "PERF_CYCLES_LO"},
        {"op": "show", "offset": "64", "label": "PERF_CYCLES_HI"},
        {"op": "show", "offset": "68", "label": "PERF_LANE_OPS_LO"},
        {"op": "show", "offset": "6c", "label": "PERF_LANE_OPS_HI"},
        {"op": "show", "offset": "78", "label": "PERF_SCALE_OPS_LO"},
        {"op": "show", "offset": "7c", "label": "PERF_SCALE_OPS_HI"},
        {"op": "utilization", "min": min_utilization},
        {"op": "wait"}]})
