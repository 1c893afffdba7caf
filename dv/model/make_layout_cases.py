#!/usr/bin/env python3

import json
import os

import bnt_model as bm

HERE = os.path.dirname(os.path.abspath(__file__))
OUT = os.path.join(HERE, "..", "tests", "cases")
LONG_OUT = os.path.join(OUT, "long")
RING = {"base": "100000", "size": 32}
PAGE = 0x1000
OPERANDS = [[0, "zero"], [2, "pm1"], [3, "one"], [-2, "pm1"], [-3, "zero"]]


# the case files are generated, so change the tables here and run the script again
def write(folder, name, case):
    case = dict(case, generated_by="dv/model/make_layout_cases.py")
    with open(os.path.join(folder, name + ".json"), "w") as handle:
        json.dump(case, handle, indent=1)
        handle.write("\n")


class Buffers:
    """Buffers placed one after another on 4 KiB pages."""

    def __init__(self, base=0x200000):
        self.next = base
        self.table = {}

    def add(self, name, n, fill=None, values=None):
        size = (bm.SLOT_BYTES * n + PAGE - 1) // PAGE * PAGE
        entry = {"addr": "%x" % self.next, "n": n}
        if fill:
            entry["fill"] = fill
        if values:
            entry["set"] = [[index % n, value] for index, value in values]
        self.table[name] = entry
        self.next += size
        return name


def build(lanes, log_onchip, field_w):
    return {"lanes": lanes, "log_onchip": log_onchip, "field_w": field_w}


def max_log_n(spec):
    return bm.default_max_log_n(spec["log_onchip"], bm.two_adicity(bm.MODULI[spec["field_w"]] - 1))


def field(spec):
    return bm.Field(spec["field_w"], bm.MODULI[spec["field_w"]])


def job(kind, log_n, src, dst, layout, coset, **extra):
    entry = {"type": kind, "log_n": log_n, "layout": layout, "coset": coset, "src": src, "dst": dst, "expect": "DONE"}
    if coset and kind == "inverse":
        entry["coset_gen"] = "inverse"
    entry.update(extra)
    return entry


def cycle_budget(spec, jobs):
    """Twice the butterfly and scale cycles plus two bus cycles per element and pass, with the bit-reversal pass."""
    total = 0
    for entry in jobs:
        log_n = entry["log_n"]
        n = 1 << log_n
        memory_passes = bm.passes(log_n, spec["log_onchip"]) + (1 if entry["layout"] == 0 else 0)
        total += (n // 2 * log_n + n) // spec["lanes"] + 2 * n * memory_passes
    return 2 * total + 100000


def passes_text(spec, log_n, layout):
    count = bm.passes(log_n, spec["log_onchip"])
    return "2^%d points, %d passes%s" % (log_n, count, " and the bit-reversal pass" if layout == 0 else "")


def write_case(name, description, spec, config, buffers, steps, jobs, equal):
    budget = cycle_budget(spec, jobs)
    write(OUT, name, {"description": description, "build": spec, "seed": config[4], "config": config, "ring": RING,
                      "wait_cycles": budget, "max_cycles": max(2000000, 2 * budget), "buffers": buffers.table,
                      "steps": [{"op": "apbr", "offset": "4", "comment": "CAPS with MAX_LOG_N %d" % max_log_n(spec)}] + steps,
                      "expect_equal": equal})


# model checks at each size: forward, its inverse, an inverse of other data, and both directions in place
def size_case(name, spec, sizes, layouts, coset, config):
    buffers = Buffers()
    steps = []
    jobs = []
    equal = []
    for log_n in sizes:
        n = 1 << log_n
        for layout in layouts:
            tag = "%d_%d" % (log_n, layout)
            source = buffers.add("x" + tag, n, "random", OPERANDS)
            other = buffers.add("y" + tag, n, "random", OPERANDS)
            place = buffers.add("q" + tag, n, "random", OPERANDS)
            spectrum = buffers.add("f" + tag, n)
            back = buffers.add("r" + tag, n)
            inverse = buffers.add("i" + tag, n)
            batch = [job("forward", log_n, source, spectrum, layout, coset),
                     job("inverse", log_n, spectrum, back, layout, coset),
                     job("inverse", log_n, other, inverse, layout, coset)]
            steps.append({"op": "jobs", "comment": passes_text(spec, log_n, layout), "jobs": batch})
            in_place = [job("forward", log_n, place, place, layout, coset, root_power=3),
                        job("inverse", log_n, place, place, layout, coset)]
            steps.append({"op": "jobs", "comment": "in place", "jobs": in_place})
            jobs += batch + in_place
            equal.append([source, back])
    kind = "coset " if coset else ""
    description = ("%sfour-step transforms with LAYOUT %s at 2^%s points (two passes up to 2^%d, MAX_LOG_N %d): a "
                   "forward job, the inverse of its result, which returns the source, an inverse of other data, then "
                   "a forward job with the cube of the root and an inverse job in place (SRC = DST); every source "
                   "holds 0, 1 and P-1" % (kind, " and ".join(str(layout) for layout in layouts),
                                           ", 2^".join(str(s) for s in sizes), 2 * spec["log_onchip"] - 3,
                                           max_log_n(spec)))
    write_case(name, description, spec, config, buffers, steps, jobs, equal)


LAYOUT_BUILDS = [
    ("fs_l0_o4_w16_l1", build(1, 4, 16), [5, 6], [150, 20, 20, 1, 301]),
    ("fs_l0_o5_w32_l4", build(4, 5, 32), [7, 9], [60, 20, 20, 1, 302]),
    ("fs_l0_o6_w16_l2", build(2, 6, 16), [9, 11], [30, 30, 15, 1, 303]),
    ("fs_l0_o7_w32_l1", build(1, 7, 32), [10, 12], [150, 20, 20, 1, 304]),
    ("fs_l0_o8_w32_l4", build(4, 8, 32), [13, 14], [10, 5, 25, 1, 305]),
]

COSET_BUILDS = [
    ("fs_coset_o4_w16_l2", build(2, 4, 16), [5, 6], [40, 20, 20, 1, 311]),
    ("fs_coset_o5_w32_l1", build(1, 5, 32), [7, 8], [150, 20, 20, 1, 312]),
    ("fs_coset_o6_w16_l4", build(4, 6, 16), [8, 10], [60, 30, 20, 1, 313]),
    ("fs_coset_o7_w16_l2", build(2, 7, 16), [9, 12], [150, 20, 20, 1, 314]),
    ("fs_coset_o8_w32_l1", build(1, 8, 32), [12, 14], [30, 30, 15, 1, 315]),
]

for name, spec, sizes, config in LAYOUT_BUILDS:
    size_case(name, spec, sizes, [0], 0, config)

for name, spec, sizes, config in COSET_BUILDS:
    size_case(name, spec, sizes, [0, 1], 1, config)


# round trips with other roots and generators
def round_trip_case(name, spec, sizes, variants, config):
    fld = field(spec)
    p = fld.p
    buffers = Buffers()
    steps = []
    jobs = []
    equal = []
    for log_n in sizes:
        n = 1 << log_n
        for number, (layout, coset, root_power, generator) in enumerate(variants):
            tag = "%d_%d" % (log_n, number)
            source = buffers.add("x" + tag, n, "random", OPERANDS)
            spectrum = buffers.add("f" + tag, n)
            back = buffers.add("r" + tag, n)
            extra = {}
            inverse_extra = {}
            if coset:
                extra["coset_gen"] = "%x" % fld.to_mont(generator)
                inverse_extra["coset_gen"] = "%x" % fld.to_mont(pow(generator, p - 2, p))
            pair = [job("forward", log_n, source, spectrum, layout, coset, root_power=root_power, **extra),
                    job("inverse", log_n, spectrum, back, layout, coset, root_power=root_power, **inverse_extra)]
            steps.append({"op": "jobs", "comment": "%s, LAYOUT %d, COSET %d" % (passes_text(spec, log_n, layout), layout, coset),
                          "jobs": pair})
            jobs += pair
            equal.append([source, back])
    description = ("round trips at 2^%s points: a forward four-step job and an inverse job with the inverse root and "
                   "generator return the source exactly, with LAYOUT 0 without and with a coset and LAYOUT 1 with a "
                   "coset, roots that are odd powers of the primitive root and generators other than the default"
                   % ", 2^".join(str(s) for s in sizes))
    write_case(name, description, spec, config, buffers, steps, jobs, equal)


ROUND_TRIPS = [
    ("fs_rt_o4_w32_l4", build(4, 4, 32), [5, 6], [(0, 0, 5, 1), (0, 1, 1, 3), (1, 1, 7, 0x12345)], [150, 20, 20, 1, 321]),
    ("fs_rt_o6_w16_l1", build(1, 6, 16), [8, 12], [(0, 0, 3, 1), (0, 1, 3, 0x2FFF), (1, 1, 1, 5)], [60, 20, 20, 1, 322]),
    ("fs_rt_o7_w32_l2", build(2, 7, 32), [11, 13], [(0, 0, 1, 1), (0, 1, 5, 7), (1, 1, 3, 0x7EFFFFFF)], [100, 30, 20, 1, 323]),
]

for name, spec, sizes, variants, config in ROUND_TRIPS:
    round_trip_case(name, spec, sizes, variants, config)


# full build at 2^13
FULL = build(4, 12, 256)


def full_case(name, coset, layouts, config):
    n = 1 << 13
    buffers = Buffers(0x400000)
    steps = []
    jobs = []
    equal = []
    for layout in layouts:
        tag = str(layout)
        source = buffers.add("x" + tag, n, "random", OPERANDS)
        spectrum = buffers.add("f" + tag, n)
        back = buffers.add("r" + tag, n)
        other = buffers.add("y" + tag, n, "random")
        inverse = buffers.add("i" + tag, n)
        batch = [job("forward", 13, source, spectrum, layout, coset),
                 job("inverse", 13, spectrum, back, layout, coset),
                 job("inverse", 13, other, inverse, layout, coset)]
        steps.append({"op": "jobs", "comment": "LAYOUT %d" % layout, "jobs": batch})
        jobs += batch
        equal.append([source, back])
    kind = "coset " if coset else ""
    description = ("2^13-point %sforward and inverse four-step jobs with LAYOUT %s in the full build: a forward job, "
                   "the inverse of its result, which returns the source, and an inverse of other data"
                   % (kind, " and ".join(str(layout) for layout in layouts)))
    write_case(name, description, FULL, config, buffers, steps, jobs, equal)


full_case("fs_l0_full_2p13", 0, [0], [150, 20, 20, 1, 331])
full_case("fs_coset_full_2p13", 1, [0, 1], [150, 20, 20, 1, 332])


# three passes at LOG_ONCHIP 10: a forward job and the inverse of its result
def three_pass_case(name, spec, log_n, layout, coset, config):
    n = 1 << log_n
    buffers = Buffers(0x400000)
    source = buffers.add("x", n, "random", OPERANDS)
    spectrum = buffers.add("f", n)
    back = buffers.add("r", n)
    jobs = [job("forward", log_n, source, spectrum, layout, coset),
            job("inverse", log_n, spectrum, back, layout, coset)]
    steps = [{"op": "cycles", "label": "start"},
             {"op": "jobs", "comment": passes_text(spec, log_n, layout), "jobs": jobs},
             {"op": "cycles", "label": "done"}]
    kind = "coset " if coset else ""
    description = ("a three-pass %sforward four-step job with LAYOUT %d at 2^%d points (two passes up to 2^%d, "
                   "MAX_LOG_N %d) and the inverse of its result, which returns the source; the source holds 0, 1 "
                   "and P-1" % (kind, layout, log_n, 2 * spec["log_onchip"] - 3, max_log_n(spec)))
    write_case(name, description, spec, config, buffers, steps, jobs, [[source, back]])


three_pass_case("fs_l0_o10_w32_l4_3p", build(4, 10, 32), 18, 0, 0, [150, 20, 20, 1, 341])
three_pass_case("fs_coset_o10_w32_l4_3p", build(4, 10, 32), 18, 1, 1, [150, 20, 20, 1, 342])


# long coset runs, outside CI
LONG_BUILD = dict(build(4, 12, 32), modulus="7f000001")
write(LONG_OUT, "long_2p21_coset_w32", {
    "description": "a 2^21-point inverse coset job with LAYOUT 1, the size whose coset table must fit beside the stage "
                   "tables, checked by direct evaluation of sampled outputs, then the forward coset job in place, "
                   "which must return the seeded source",
    "build": LONG_BUILD, "config": [150, 20, 20, 1, 21], "seed": 21, "log_n": 21,
    "job": {"type": "inverse", "layout": 1, "coset": 1}, "round_trip": True, "samples": 6,
    "wait_cycles": 60000000})
write(LONG_OUT, "long_2p20_coset_perf_w32", {
    "description": "a 2^20-point inverse coset job with LAYOUT 1 alone with four lanes, a read latency of 150 cycles "
                   "and 20% ready stalls, which prints PERF_CYCLES, PERF_LANE_OPS and PERF_SCALE_OPS, checked by "
                   "direct evaluation of sampled outputs",
    "build": LONG_BUILD, "config": [150, 20, 20, 1, 20], "seed": 20, "log_n": 20,
    "job": {"type": "inverse", "layout": 1, "coset": 1}, "samples": 6, "perf": True,
    "wait_cycles": 30000000})


# long runs of three passes in layout 0 and with coset
# the inverse job is checked by direct evaluation of sampled outputs, and the forward job in place, where
# given, must return the seeded source
def long_case(name, spec, log_n, layout, coset, round_trip, seed, wait, what):
    case = {"description": what, "build": spec, "config": [150, 20, 20, 1, seed], "seed": seed, "log_n": log_n,
            "job": {"type": "inverse" if layout == 0 or coset else "forward", "layout": layout, "coset": coset},
            "round_trip": round_trip, "samples": 6, "wait_cycles": wait}
    write(LONG_OUT, name, case)


def long_text(spec, log_n, layout, coset, round_trip):
    kind = "inverse" if layout == 0 or coset else "forward"
    text = "a 2^%d-point %s%s job with LAYOUT %d at LOG_ONCHIP %d in %d passes%s, checked by direct evaluation of " \
        "sampled outputs" % (log_n, kind, " coset" if coset else "", layout, spec["log_onchip"],
                             bm.passes(log_n, spec["log_onchip"]), " and the bit-reversal pass" if layout == 0 else "")
    if round_trip:
        text += ", then the %s job in place, which must return the seeded source" % (
            "forward" if kind == "inverse" else "inverse")
    return text


LONG_W64 = build(4, 12, 64)
LONG_RUNS = [
    ("long_2p16_coset_l0_w64_o8", build(4, 8, 64), 16, 0, 1, True, 16, 20000000),
    ("long_2p24_coset_l0_w64", LONG_W64, 24, 0, 1, True, 24, 400000000),
    ("long_2p20_o11_w32", dict(build(4, 11, 32), modulus="7f000001"), 20, 1, 0, True, 31, 60000000),
    ("long_2p20_l0_o11_w32", dict(build(4, 11, 32), modulus="7f000001"), 20, 0, 0, True, 32, 60000000),
    ("long_2p20_coset_o11_w32", dict(build(4, 11, 32), modulus="7f000001"), 20, 1, 1, True, 33, 60000000),
    ("long_2p22_l0_o12_w32", LONG_BUILD, 22, 0, 0, False, 34, 200000000),
    ("long_2p22_coset_o12_w32", LONG_BUILD, 22, 1, 1, False, 35, 200000000),
]

for name, spec, log_n, layout, coset, round_trip, seed, wait in LONG_RUNS:
    long_case(name, spec, log_n, layout, coset, round_trip, seed, wait,
              long_text(spec, log_n, layout, coset, round_trip))
