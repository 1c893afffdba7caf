#!/usr/bin/env python3

import json
import os

OUT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")


# the case files are generated, so change the tables here and run the script again
def write(name, case):
    case = dict(case, generated_by="dv/model/make_cases.py")
    with open(os.path.join(OUT, name + ".json"), "w") as f:
        json.dump(case, f, indent=1)
        f.write("\n")


def sweep(name, description, lanes, log_onchip, field_w, ops_layouts, sizes, config, batch=8, extra=None):
    buffers = {}
    jobs = []
    addr = 0x200000
    for log_n in sizes:
        n = 1 << log_n
        step = max(0x1000, ((32 * n + 0xfff) // 0x1000) * 0x1000)
        buffers["src%d" % log_n] = {"addr": "%x" % addr, "n": n, "fill": "random"}
        addr += step
        for op, layout in ops_layouts:
            dst = "%s%d_%d" % (op[:3], log_n, layout)
            buffers[dst] = {"addr": "%x" % addr, "n": n}
            addr += step
            jobs.append({"type": op, "log_n": log_n, "layout": layout, "src": "src%d" % log_n, "dst": dst, "expect": "DONE"})
    steps = [{"op": "jobs", "jobs": jobs[i:i + batch]} for i in range(0, len(jobs), batch)]
    case = {"description": description, "build": {"lanes": lanes, "log_onchip": log_onchip, "field_w": field_w},
            "seed": lanes * 1000 + log_onchip * 10 + field_w, "config": config,
            "ring": {"base": "100000", "size": 64}, "buffers": buffers, "steps": steps}
    write(name, case)


# sweeps
ALL_KINDS = [("forward", 0), ("forward", 1), ("inverse", 0), ("inverse", 1)]
sweep("sweep_w256_o6_l1", "forward and inverse, every size, both layouts", 1, 6, 256, ALL_KINDS, range(1, 7), [20, 8, 10, 1, 11])
sweep("sweep_w16_o6_l1", "forward and inverse, every size, both layouts", 1, 6, 16, ALL_KINDS, range(1, 7), [40, 5, 15, 1, 12])
sweep("sweep_w16_o12_l1", "forward and inverse, every size up to 2^12", 1, 12, 16, [("forward", 0), ("inverse", 1)], range(1, 13), [30, 10, 10, 1, 13], batch=6)
sweep("sweep_w16_o12_l1_alt", "the other layouts, every size up to 2^12", 1, 12, 16, [("forward", 1), ("inverse", 0)], range(1, 13), [150, 20, 20, 1, 14], batch=6)
sweep("sweep_w256_o12_l1", "large and small sizes of a full build", 1, 12, 256, [("forward", 0), ("inverse", 1)], [1, 5, 12], [60, 20, 10, 1, 15], batch=6)
sweep("sweep_w256_o6_l2", "two lanes, every size", 2, 6, 256, [("forward", 1), ("inverse", 0)], range(1, 7), [150, 20, 20, 1, 16])
sweep("sweep_w256_o6_l4", "four lanes, every size", 4, 6, 256, [("forward", 0), ("inverse", 1)], range(1, 7), [10, 5, 20, 1, 17])
sweep("sweep_w16_o8_l4", "four lanes, every size", 4, 8, 16, ALL_KINDS, range(1, 9), [25, 25, 5, 1, 18])
sweep("sweep_w32_o5_l2", "32-bit field, two lanes", 2, 5, 32, ALL_KINDS, range(1, 6), [5, 5, 30, 1, 19])
sweep("sweep_w64_o4_l4", "64-bit field, four lanes, smallest scratchpad", 4, 4, 64, ALL_KINDS, range(1, 5), [5, 5, 30, 1, 20])


def buf(addr, n, fill=None, set_=None):
    b = {"addr": "%x" % addr, "n": n}
    if fill:
        b["fill"] = fill
    if set_:
        b["set"] = set_
    return b


def case(name, description, build, config, buffers, steps, **kw):
    c = {"description": description, "build": build, "seed": len(name) * 37 + 5,
         "config": config, "ring": kw.pop("ring", {"base": "100000", "size": 16}), "buffers": buffers, "steps": steps}
    c.update(kw)
    write(name, c)


BUILD_W256 = {"lanes": 1, "log_onchip": 6, "field_w": 256}
BUILD_W16 = {"lanes": 1, "log_onchip": 6, "field_w": 16}

# registers
case("registers", "register reset values, access rules and one job", BUILD_W256, [10, 10, 10, 1, 3],
     {"a": buf(0x200000, 2, "random"), "b": buf(0x201000, 2)},
     [{"op": "apbr", "offset": "0", "expect": "424e5401"},
      {"op": "apbr", "offset": "4"}, {"op": "apbr", "offset": "8"},
      {"op": "apbr", "offset": "c", "expect": "0"}, {"op": "apbr", "offset": "7fc", "expect": "0"},
      {"op": "apbw", "offset": "c", "value": "ffffffff"}, {"op": "apbr", "offset": "c", "expect": "0"},
      {"op": "apbr", "offset": "10", "expect": "1"},
      {"op": "apbr", "offset": "20", "expect": "100000"},
      {"op": "apbw", "offset": "20", "value": "300000"},
      {"op": "apbr", "offset": "20", "expect": "100000", "comment": "ring base is locked while enabled"},
      {"op": "apbw", "offset": "10", "value": "0"},
      {"op": "apbw", "offset": "20", "value": "1000007f"},
      {"op": "apbr", "offset": "20", "expect": "10000000"},
      {"op": "apbw", "offset": "24", "value": "12345678"},
      {"op": "apbr", "offset": "24", "expect": "12345678"},
      {"op": "apbw", "offset": "24", "value": "0"},
      {"op": "apbw", "offset": "20", "value": "100000"},
      {"op": "apbw", "offset": "28", "value": "10"},
      {"op": "apbw", "offset": "2c", "value": "10", "comment": "head not below size is ignored"},
      {"op": "apbr", "offset": "2c", "expect": "0"},
      {"op": "apbw", "offset": "44", "value": "ffffffff"},
      {"op": "apbr", "offset": "44", "expect": "7"},
      {"op": "apbw", "offset": "44", "value": "0"},
      {"op": "apbw", "offset": "10", "value": "1"},
      {"op": "apbr", "offset": "10", "expect": "1"},
      {"op": "apbr", "offset": "74", "expect": "0"},
      {"op": "apbr", "offset": "14", "expect": "0", "mask": "73"},
      {"op": "apbr", "offset": "50", "expect": "0"}, {"op": "apbr", "offset": "54", "expect": "0"},
      {"op": "apbr", "offset": "48", "expect": "0"}, {"op": "apbr", "offset": "70", "expect": "0"},
      {"op": "jobs", "jobs": [{"type": "forward", "log_n": 1, "src": "a", "dst": "b", "expect": "DONE"}]},
      {"op": "apbw", "offset": "74", "value": "1"},
      {"op": "apbr", "offset": "70", "expect": "0"},
      {"op": "apbr", "offset": "60", "expect": "0", "mask": "ffffffff", "comment": "counters cleared while idle"},
      {"op": "apbr", "offset": "68", "expect": "0"},
      ])

# round trips
case("roundtrip_w256", "forward then inverse returns the input, plain and coset, both layouts, in one batch",
     {"lanes": 1, "log_onchip": 6, "field_w": 256}, [30, 10, 15, 1, 4],
     {"a": buf(0x200000, 64, "random"), "b": buf(0x202000, 64), "c": buf(0x204000, 64),
      "d": buf(0x206000, 64), "e": buf(0x208000, 64), "f": buf(0x20a000, 16, "corners"), "g": buf(0x20b000, 16), "h": buf(0x20c000, 16)},
     [{"op": "jobs", "jobs": [
         {"type": "forward", "log_n": 6, "src": "a", "dst": "b", "expect": "DONE"},
         {"type": "inverse", "log_n": 6, "src": "b", "dst": "c", "expect": "DONE"}]},
      {"op": "jobs", "jobs": [
         {"type": "forward", "log_n": 6, "layout": 1, "coset": 1, "coset_gen": "gen", "root_power": 3, "src": "a", "dst": "d", "expect": "DONE"},
         {"type": "inverse", "log_n": 6, "layout": 1, "coset": 1, "coset_gen": "inverse", "root_power": 3, "src": "d", "dst": "e", "expect": "DONE"},
         {"type": "forward", "log_n": 4, "layout": 1, "coset": 1, "src": "f", "dst": "g", "expect": "DONE"},
         {"type": "inverse", "log_n": 4, "layout": 1, "coset": 1, "coset_gen": "inverse", "src": "g", "dst": "h", "expect": "DONE"}]}],
     expect_equal=[["a", "c"], ["a", "e"], ["f", "h"]])
case("roundtrip_w16", "forward then inverse returns the input at a 16-bit field",
     {"lanes": 2, "log_onchip": 8, "field_w": 16}, [150, 20, 20, 1, 5],
     {"a": buf(0x200000, 256, "random"), "b": buf(0x210000, 256), "c": buf(0x220000, 256),
      "d": buf(0x230000, 256), "e": buf(0x240000, 256)},
     [{"op": "jobs", "jobs": [
         {"type": "forward", "log_n": 8, "layout": 1, "src": "a", "dst": "b", "expect": "DONE"},
         {"type": "inverse", "log_n": 8, "layout": 1, "src": "b", "dst": "c", "expect": "DONE"},
         {"type": "forward", "log_n": 8, "coset": 1, "src": "a", "dst": "d", "expect": "DONE"},
         {"type": "inverse", "log_n": 8, "coset": 1, "coset_gen": "inverse", "src": "d", "dst": "e", "expect": "DONE"}]}],
     expect_equal=[["a", "c"], ["a", "e"]])

# corner operands
for w in (256, 16):
    case("corners_w%d" % w, "operands 0, 1, P-1 and their Montgomery forms in every job type",
         {"lanes": 1, "log_onchip": 5, "field_w": w}, [10, 30, 10, 1, 6],
         {"a": buf(0x200000, 32, "corners"), "b": buf(0x201000, 32, "corners", [[0, "pm1"], [1, "pm1"], [31, "zero"]]),
          "z": buf(0x202000, 32, "random", [[i, "zero"] for i in range(32)]),
          "c": buf(0x203000, 32), "d": buf(0x204000, 32), "e": buf(0x205000, 32), "f": buf(0x206000, 32),
          "g": buf(0x207000, 2, None), "h": buf(0x208000, 2, "corners", [[0, "pm1"], [1, "pm1"]])},
         [{"op": "jobs", "jobs": [
             {"type": "pointwise", "log_n": 5, "src": "a", "src2": "b", "dst": "c", "expect": "DONE"},
             {"type": "forward", "log_n": 5, "src": "a", "dst": "d", "expect": "DONE"},
             {"type": "inverse", "log_n": 5, "layout": 1, "src": "b", "dst": "e", "expect": "DONE"},
             {"type": "forward", "log_n": 5, "coset": 1, "src": "z", "dst": "f", "expect": "DONE"},
             {"type": "forward", "log_n": 1, "src": "h", "dst": "g", "expect": "DONE"}]}])

# bad roots
case("bad_root", "non-primitive roots and roots not below P leave the destination untouched",
     BUILD_W256, [20, 10, 10, 1, 7],
     {"a": buf(0x200000, 64, "random"), "n": buf(0x202000, 16, "random", [[3, "p"]]), "b": buf(0x204000, 64), "c": buf(0x206000, 64),
      "d": buf(0x208000, 64), "e": buf(0x20a000, 64), "f": buf(0x20c000, 2), "g": buf(0x20d000, 16), "h": buf(0x20e000, 2),
      "k": buf(0x20f000, 16)},
     [{"op": "jobs", "jobs": [
         {"type": "forward", "log_n": 6, "root": "half", "src": "a", "dst": "b", "expect": "BAD_ROOT"},
         {"type": "inverse", "log_n": 6, "root": "double", "src": "a", "dst": "c", "expect": "BAD_ROOT"},
         {"type": "forward", "log_n": 6, "root": "plus_p", "src": "a", "dst": "d", "expect": "BAD_ROOT"},
         {"type": "forward", "log_n": 6, "root": "top", "src": "a", "dst": "e", "expect": "BAD_ROOT"},
         {"type": "forward", "log_n": 1, "root": "one", "src": "a", "dst": "f", "expect": "BAD_ROOT"},
         {"type": "forward", "log_n": 4, "root": "half", "src": "n", "dst": "g", "expect": "BAD_ROOT"},
         {"type": "forward", "log_n": 1, "root": "plus_p", "src": "a", "dst": "h", "expect": "BAD_ROOT"},
         {"type": "forward", "log_n": 4, "root": "max", "src": "a", "dst": "k", "expect": "BAD_ROOT"}]}])
case("bad_root_w16", "roots with a bit above the field width", BUILD_W16, [40, 10, 20, 1, 8],
     {"a": buf(0x200000, 16, "random"), "b": buf(0x201000, 16), "c": buf(0x202000, 16), "d": buf(0x203000, 2), "e": buf(0x204000, 16)},
     [{"op": "jobs", "jobs": [
         {"type": "forward", "log_n": 4, "root": "high", "src": "a", "dst": "b", "expect": "BAD_ROOT"},
         {"type": "inverse", "log_n": 4, "root": "top", "src": "a", "dst": "c", "expect": "BAD_ROOT"},
         {"type": "forward", "log_n": 1, "root": "plus_p", "src": "a", "dst": "d", "expect": "BAD_ROOT"},
         {"type": "forward", "log_n": 4, "src": "a", "dst": "e", "expect": "DONE"}]}])

# non-canonical sources
case("non_canonical", "sources with elements not below P; the lowest index is reported and a valid job follows",
     BUILD_W256, [60, 15, 15, 1, 9],
     {"a": buf(0x200000, 64, "random", [[37, "p"], [12, "max"]]), "b": buf(0x202000, 64),
      "c": buf(0x204000, 8, "random", [[7, "p+1"]]), "d": buf(0x205000, 8),
      "x": buf(0x206000, 16, "random", [[9, "p"]]), "y": buf(0x207000, 16, "random", [[4, "pm1"], [6, "max"]]), "z": buf(0x208000, 16),
      "g": buf(0x209000, 16, "random"), "h": buf(0x20a000, 16),
      "k": buf(0x20b000, 2, "random", [[0, "p"]]), "m": buf(0x20c000, 2)},
     [{"op": "jobs", "jobs": [
         {"type": "forward", "log_n": 6, "src": "a", "dst": "b", "expect": "NON_CANONICAL"},
         {"type": "inverse", "log_n": 3, "layout": 1, "src": "c", "dst": "d", "expect": "NON_CANONICAL"},
         {"type": "forward", "log_n": 4, "src": "g", "dst": "h", "expect": "DONE"}]},
      {"op": "jobs", "jobs": [
         {"type": "pointwise", "log_n": 4, "src": "x", "src2": "y", "dst": "z", "expect": "NON_CANONICAL"},
         {"type": "forward", "log_n": 1, "src": "k", "dst": "m", "expect": "NON_CANONICAL"}]}])
case("non_canonical_w16", "elements with a bit above the field width", BUILD_W16, [20, 20, 10, 1, 10],
     {"a": buf(0x200000, 32, "random", [[20, "high"], [30, "p"]]), "b": buf(0x201000, 32),
      "c": buf(0x202000, 4, "random", [[3, "8000000000000000000000000000000000000000000000000000000000000001"]]),
      "d": buf(0x203000, 4), "e": buf(0x204000, 32, "random"), "f": buf(0x205000, 32)},
     [{"op": "jobs", "jobs": [
         {"type": "forward", "log_n": 5, "src": "a", "dst": "b", "expect": "NON_CANONICAL"},
         {"type": "pointwise", "log_n": 2, "src": "e", "src2": "c", "dst": "d", "expect": "NON_CANONICAL"},
         {"type": "inverse", "log_n": 5, "src": "e", "dst": "f", "expect": "DONE"}]}])

# bad descriptors
case("bad_desc", "every descriptor rule of this build, ahead of a bad root, with a valid job last",
     BUILD_W256, [20, 10, 10, 1, 11],
     {"a": buf(0x200000, 64, "random"), "n": buf(0x202000, 64, "random", [[0, "p"]]),
      "b0": buf(0x210000, 64), "b1": buf(0x212000, 64), "b2": buf(0x214000, 64), "b3": buf(0x216000, 64),
      "b4": buf(0x218000, 64), "b5": buf(0x21a000, 64), "b6": buf(0x21c000, 64), "b7": buf(0x21e000, 64),
      "b8": buf(0x220000, 64), "b9": buf(0x222000, 64), "ba": buf(0x224000, 64), "bb": buf(0x226000, 64),
      "c0": buf(0x230000, 64), "c1": buf(0x232000, 64), "c2": buf(0x234000, 64), "c3": buf(0x236000, 64),
      "c4": buf(0x238000, 64), "c5": buf(0x23a000, 64)},
     [{"op": "jobs", "jobs": [
         {"type": "reserved", "log_n": 4, "src": "a", "dst": "b0", "expect": "BAD_DESC"},
         {"type": "reserved", "log_n": 4, "root": "half", "src": "n", "dst": "b1", "expect": "BAD_DESC"},
         {"type": "forward", "log_n": 0, "src": "a", "dst": "b2", "expect": "BAD_DESC"},
         {"type": "forward", "log_n": 13, "src": "a", "dst": "b3", "expect": "BAD_DESC"},
         {"type": "inverse", "log_n": 31, "root": "1", "src": "a", "dst": "b4", "expect": "BAD_DESC"},
         {"type": "forward", "log_n": 4, "src": "a", "src_offset": 32, "dst": "b5", "expect": "BAD_DESC"},
         {"type": "forward", "log_n": 4, "src": "a", "dst": "b6", "dst_offset": 16, "root": "half", "expect": "BAD_DESC"},
         {"type": "pointwise", "log_n": 4, "src": "a", "src2": "a", "src2_offset": 8, "dst": "b7", "expect": "BAD_DESC"},
         {"type": "forward", "log_n": 4, "coset": 1, "coset_gen": "plus_p", "src": "a", "dst": "b8", "expect": "BAD_DESC"},
         {"type": "inverse", "log_n": 4, "coset": 1, "coset_gen": "max", "src": "a", "dst": "b9", "expect": "BAD_DESC"},
         {"type": "pointwise", "log_n": 7, "src": "a", "src2": "ba", "src2_offset": 2048, "dst": "ba", "expect": "BAD_DESC"},
         {"type": "forward", "log_n": 4, "src": "n", "dst": "bb", "src_offset": 4, "expect": "BAD_DESC"}]},
      {"op": "jobs", "comment": "near misses that are valid", "jobs": [
         {"type": "forward", "log_n": 4, "coset": 0, "coset_gen": "plus_p", "src": "a", "dst": "c0", "expect": "DONE"},
         {"type": "forward", "log_n": 4, "src": "a", "src2": "a", "src2_offset": 8, "dst": "c1", "expect": "DONE"},
         {"type": "pointwise", "log_n": 4, "coset": 1, "coset_gen": "max", "root": "max", "src": "a", "src2": "a", "dst": "c2", "expect": "DONE"},
         {"type": "forward", "log_n": 6, "ctrl_reserved": "fffffc00", "reserved_fill": 255, "src": "a", "dst": "c3", "expect": "DONE"},
         {"type": "inverse", "log_n": 6, "layout": 1, "src": "a", "src_offset": 64, "dst": "c4", "dst_offset": 1024, "expect": "DONE"}]}])

# pointwise
for w, lanes in ((256, 1), (16, 4)):
    case("pointwise_w%d_l%d" % (w, lanes), "pointwise products of every size, in place and out of place",
         {"lanes": lanes, "log_onchip": 6, "field_w": w}, [25, 25, 20, 1, 12 + lanes],
         {"x": buf(0x200000, 64, "random"), "y": buf(0x202000, 64, "random"), "z": buf(0x204000, 64),
          "u": buf(0x206000, 64, "random"), "v": buf(0x208000, 2), "s": buf(0x209000, 8, "corners"), "t": buf(0x20a000, 8)},
         [{"op": "jobs", "jobs": [
             {"type": "pointwise", "log_n": 6, "src": "x", "src2": "y", "dst": "z", "expect": "DONE"},
             {"type": "pointwise", "log_n": 1, "src": "x", "src2": "y", "dst": "v", "expect": "DONE"},
             {"type": "pointwise", "log_n": 3, "src": "s", "src2": "s", "dst": "t", "expect": "DONE"}]},
          {"op": "jobs", "comment": "in place, result over the first source", "jobs": [
             {"type": "pointwise", "log_n": 6, "src": "u", "src2": "y", "dst": "u", "expect": "DONE"}]}])

# mixed stream
case("mixed_stream", "back-to-back jobs of mixed sizes and layouts, a dependent chain and two jobs to one destination",
     {"lanes": 2, "log_onchip": 7, "field_w": 256}, [150, 20, 20, 1, 21],
     {"a": buf(0x200000, 128, "random"), "b": buf(0x204000, 128), "c": buf(0x208000, 128),
      "d": buf(0x20c000, 8, "random"), "e": buf(0x20d000, 8), "f": buf(0x20e000, 32, "random"), "g": buf(0x20f000, 32),
      "p": buf(0x210000, 2, "random"), "q": buf(0x211000, 2, "random"), "same": buf(0x212000, 2),
      "r": buf(0x213000, 32), "s": buf(0x214000, 32, "random"), "t": buf(0x215000, 32)},
     [{"op": "jobs", "jobs": [
         {"type": "forward", "log_n": 7, "layout": 1, "src": "a", "dst": "b", "expect": "DONE"},
         {"type": "inverse", "log_n": 7, "layout": 1, "src": "b", "dst": "c", "expect": "DONE"},
         {"type": "forward", "log_n": 3, "src": "d", "dst": "e", "expect": "DONE"},
         {"type": "inverse", "log_n": 5, "layout": 1, "coset": 1, "src": "f", "dst": "g", "expect": "DONE"},
         {"type": "forward", "log_n": 1, "src": "p", "dst": "same", "expect": "DONE"},
         {"type": "forward", "log_n": 1, "src": "q", "dst": "same", "expect": "DONE"},
         {"type": "pointwise", "log_n": 5, "src": "g", "src2": "s", "dst": "r", "expect": "DONE"},
         {"type": "forward", "log_n": 5, "src": "r", "dst": "t", "expect": "DONE"},
         {"type": "forward", "log_n": 5, "layout": 1, "src": "t", "dst": "t", "expect": "DONE"}]}],
     expect_equal=[["a", "c"]])

# AXI data errors
case("axi_read_error", "read errors in the middle of a load, with priority over non-canonical and under a bad root, then jobs of other sizes",
     BUILD_W256, [150, 20, 20, 1, 22],
     {"a": buf(0x200c00, 64, "random"), "b": buf(0x204000, 64), "n": buf(0x206c00, 64, "random", [[3, "p"]]), "c": buf(0x20a000, 64),
      "x": buf(0x20cc00, 64, "random"), "y": buf(0x20ec00, 64, "random"), "z": buf(0x212000, 64),
      "d": buf(0x214000, 64), "s": buf(0x216000, 16, "random"), "t": buf(0x217000, 16), "u": buf(0x218000, 4, "random"), "v": buf(0x219000, 4)},
     [{"op": "err", "buffer": "a", "element": 32, "kind": "r", "resp": 2},
      {"op": "err", "buffer": "n", "element": 32, "kind": "r", "resp": 3},
      {"op": "err", "buffer": "y", "element": 32, "kind": "r", "resp": 3},
      {"op": "jobs", "jobs": [
          {"type": "forward", "log_n": 6, "src": "a", "dst": "b", "expect": "AXI_ERROR"},
          {"type": "forward", "log_n": 4, "src": "s", "dst": "t", "expect": "DONE"}]},
      {"op": "jobs", "jobs": [
          {"type": "inverse", "log_n": 6, "layout": 1, "src": "n", "dst": "c", "expect": "AXI_ERROR"},
          {"type": "pointwise", "log_n": 6, "src": "x", "src2": "y", "dst": "z", "expect": "AXI_ERROR"},
          {"type": "forward", "log_n": 6, "root": "half", "src": "a", "dst": "d", "expect": "BAD_ROOT"},
          {"type": "forward", "log_n": 2, "src": "u", "dst": "v", "expect": "DONE"}]},
      {"op": "errclear"},
      {"op": "jobs", "jobs": [{"type": "forward", "log_n": 6, "src": "a", "dst": "b", "expect": "DONE"}]}])
case("axi_write_error", "write errors on a destination, then a valid job of another size",
     {"lanes": 2, "log_onchip": 6, "field_w": 16}, [30, 60, 20, 1, 23],
     {"a": buf(0x200000, 64, "random"), "b": buf(0x202c00, 64), "c": buf(0x206c00, 64), "s": buf(0x208000, 8, "random"), "t": buf(0x209000, 8)},
     [{"op": "err", "buffer": "b", "element": 32, "kind": "w", "resp": 2},
      {"op": "err", "buffer": "c", "element": 32, "kind": "w", "resp": 3},
      {"op": "jobs", "jobs": [
          {"type": "forward", "log_n": 6, "src": "a", "dst": "b", "expect": "AXI_ERROR"},
          {"type": "pointwise", "log_n": 6, "src": "a", "src2": "a", "dst": "c", "expect": "AXI_ERROR"},
          {"type": "inverse", "log_n": 3, "src": "s", "dst": "t", "expect": "DONE"}]},
      {"op": "errclear"},
      {"op": "jobs", "jobs": [{"type": "forward", "log_n": 6, "layout": 1, "src": "a", "dst": "b", "expect": "DONE"}]}])

# queue errors
QUEUE_BUILD = {"lanes": 1, "log_onchip": 5, "field_w": 256}


def queue_buffers():
    return {"a": buf(0x200000, 32, "random"), "b": buf(0x201000, 32), "c": buf(0x202000, 32), "d": buf(0x203000, 32), "e": buf(0x204000, 32)}


QUEUE_JOBS = [{"type": "forward", "log_n": 5, "src": "a", "dst": "b"}, {"type": "inverse", "log_n": 5, "layout": 1, "src": "a", "dst": "c"},
         {"type": "forward", "log_n": 4, "coset": 1, "src": "a", "dst": "d"}, {"type": "pointwise", "log_n": 5, "src": "a", "src2": "a", "dst": "e"}]
case("queue_fetch_error", "a descriptor fetch error stops the queue at that descriptor; the queue restarts from RING_TAIL",
     QUEUE_BUILD, [40, 20, 20, 1, 24], queue_buffers(),
     [{"op": "err", "slot": 2, "length": 128, "kind": "r", "resp": 3},
      {"op": "jobs", "jobs": QUEUE_JOBS},
      {"op": "irq", "level": 1, "cycles": 100},
      {"op": "errclear"},
      {"op": "apbw", "offset": "40", "value": "4"},
      {"op": "irq", "level": 0, "cycles": 100},
      {"op": "apbw", "offset": "10", "value": "1"},
      {"op": "wait"}], irq_enable=4, ring={"base": "100000", "size": 8})
case("queue_status_error", "a status write error keeps the outcomes of the jobs in flight, and their status words are written once the queue is enabled again",
     QUEUE_BUILD, [40, 20, 20, 1, 25], queue_buffers(),
     [{"op": "err", "slot": 1, "length": 64, "kind": "w", "resp": 2},
      {"op": "jobs", "jobs": QUEUE_JOBS},
      {"op": "irq", "level": 1, "cycles": 100},
      {"op": "errclear"},
      {"op": "apbw", "offset": "40", "value": "7"},
      {"op": "apbw", "offset": "10", "value": "1"},
      {"op": "wait"}], irq_enable=4, ring={"base": "100000", "size": 8})

NARROW_BUILD = {"lanes": 1, "log_onchip": 4, "field_w": 16}

# the transform in place would show a second run as the transform applied twice
kept_bufs = {"p": buf(0x200000, 4, "random"), "q": buf(0x201000, 4, "random"), "r": buf(0x202000, 4), "s": buf(0x203000, 4),
             "x": buf(0x204000, 4, "random"), "u": buf(0x205000, 16, "random"), "v": buf(0x206000, 16)}
case("queue_status_kept_w16", "status writes failing with SLVERR on the first of three jobs and with DECERR on the middle one, "
     "the second failing again on the first enable; every kept status word is written after the enable and no job runs twice",
     NARROW_BUILD, [20, 10, 10, 1, 26], kept_bufs,
     [{"op": "err", "slot": 0, "length": 64, "kind": "w", "resp": 2},
      {"op": "jobs", "jobs": [
          {"type": "pointwise", "log_n": 2, "src": "p", "src2": "q", "dst": "r", "irq": 1, "expect": "DONE"},
          {"type": "pointwise", "log_n": 2, "src": "q", "src2": "p", "dst": "s", "irq": 1, "expect": "DONE"},
          {"type": "forward", "log_n": 2, "layout": 1, "src": "x", "dst": "x", "irq": 1, "expect": "DONE"}]},
      {"op": "irq", "level": 1, "cycles": 100},
      {"op": "errclear"},
      {"op": "apbw", "offset": "40", "value": "7"},
      {"op": "irq", "level": 0, "cycles": 10},
      {"op": "apbw", "offset": "10", "value": "1"},
      {"op": "wait"},
      {"op": "apbw", "offset": "40", "value": "7"},
      {"op": "err", "slot": 4, "length": 64, "kind": "w", "resp": 3},
      {"op": "jobs", "jobs": [
          {"type": "forward", "log_n": 4, "src": "u", "dst": "v", "expect": "DONE"},
          {"type": "inverse", "log_n": 2, "layout": 1, "src": "x", "dst": "x", "expect": "DONE"},
          {"type": "pointwise", "log_n": 2, "src": "p", "src2": "p", "dst": "s", "expect": "DONE"}]},
      {"op": "jobs", "comment": "queued behind the kept jobs", "jobs": [
          {"type": "forward", "log_n": 2, "src": "x", "dst": "r", "irq": 1, "expect": "DONE"}]},
      {"op": "apbw", "offset": "10", "value": "1", "comment": "the kept word fails again"},
      {"op": "wait"},
      {"op": "errclear"},
      {"op": "apbw", "offset": "40", "value": "7"},
      {"op": "apbw", "offset": "10", "value": "1"},
      {"op": "wait"}], irq_enable=7, ring={"base": "100000", "size": 8}, wait_cycles=20000)


def withdrawn_phase(phase, abort, enable_while_held):
    """Six jobs with one RING_HEAD write while the read of the second job's source waits on AR, so
    the fetch of the fourth falls due when the first completes, and the queue is disabled then."""
    base = 6 * phase
    fourth = (base + 3) % 8
    jobs = [{"type": "forward", "log_n": 3, "src": "s%d" % j, "dst": "d%d%d" % (phase, j), "expect": "DONE"} for j in range(6)]
    steps = [{"op": "watch", "slot": fourth, "kind": "r"},
             {"op": "arhold", "buffer": "s1", "length": 256},
             {"op": "jobs", "wait": False, "fetched": 3, "jobs": jobs},
             {"op": "statwait", "count": base + 1},
             {"op": "idle", "cycles": 20}]
    if abort:
        steps.append({"op": "apbw", "offset": "10", "value": "2", "in_flight": [1, 2]})
    else:
        steps.append({"op": "apbw", "offset": "10", "value": "0"})
    if enable_while_held:
        return steps + [{"op": "idle", "cycles": 10},
                        {"op": "apbw", "offset": "10", "value": "1"},
                        {"op": "idle", "cycles": 100},
                        {"op": "arfree"},
                        {"op": "wait"},
                        {"op": "watchcount", "count": 1}]
    return steps + [{"op": "idle", "cycles": 100},
                    {"op": "apbr", "offset": "14", "expect": "21", "mask": "73"},
                    {"op": "check", "slots": [fourth]},
                    {"op": "watchcount", "count": 0},
                    {"op": "arfree"},
                    {"op": "statwait"},
                    {"op": "idle", "cycles": 1000},
                    {"op": "poll", "offset": "14", "expect": "0", "mask": "1"},
                    {"op": "watchcount", "count": 0},
                    {"op": "check"},
                    {"op": "apbw", "offset": "10", "value": "1"},
                    {"op": "wait"},
                    {"op": "watchcount", "count": 1}]


withdrawn_bufs = {"s%d" % j: buf(0x200000 + 0x1000 * j, 8, "random") for j in range(6)}
for phase in range(3):
    for j in range(6):
        withdrawn_bufs["d%d%d" % (phase, j)] = buf(0x210000 + 0x10000 * phase + 0x1000 * j, 8)
case("queue_disable_fetch_w16", "CTRL.ENABLE cleared, CTRL.ABORT written, and CTRL.ABORT followed by CTRL.ENABLE, each while a data read "
     "holds AR and the next descriptor fetch is due; the queued jobs are not fetched while disabled and run normally after the enable",
     NARROW_BUILD, [7, 5, 0, 1, 27], withdrawn_bufs,
     withdrawn_phase(0, False, False) + withdrawn_phase(1, True, False) + withdrawn_phase(2, True, True),
     ring={"base": "100000", "size": 8}, wait_cycles=20000)

# abort
case("abort", "abort with three jobs in flight, then enable again and run a job",
     {"lanes": 1, "log_onchip": 8, "field_w": 16}, [150, 20, 20, 1, 26],
     {"a": buf(0x200000, 256, "random"), "b": buf(0x210000, 256), "c": buf(0x220000, 256), "d": buf(0x230000, 256),
      "e": buf(0x240000, 16, "random"), "f": buf(0x241000, 16)},
     [{"op": "jobs", "wait": False, "jobs": [
         {"type": "forward", "log_n": 8, "src": "a", "dst": "b"},
         {"type": "inverse", "log_n": 8, "layout": 1, "src": "a", "dst": "c"},
         {"type": "forward", "log_n": 8, "coset": 1, "src": "a", "dst": "d"}]},
      {"op": "abort", "in_flight": 3},
      {"op": "show", "offset": "48", "label": "last_status_after_abort"},
      {"op": "apbw", "offset": "40", "value": "7"},
      {"op": "apbw", "offset": "10", "value": "1"},
      {"op": "jobs", "jobs": [{"type": "forward", "log_n": 4, "layout": 1, "src": "e", "dst": "f", "expect": "DONE"}]}])

# reset
case("reset_traffic", "reset while jobs run, an APB read in the first cycle after reset, then a new ring and a job",
     {"lanes": 2, "log_onchip": 6, "field_w": 256}, [150, 20, 20, 1, 27],
     {"a": buf(0x200000, 64, "random"), "b": buf(0x202000, 64), "c": buf(0x204000, 64), "d": buf(0x206000, 64),
      "e": buf(0x208000, 64, "random"), "f": buf(0x20a000, 64), "g": buf(0x20c000, 8, "random"), "h": buf(0x20d000, 8)},
     [{"op": "jobs", "wait": False, "jobs": [
         {"type": "forward", "log_n": 6, "src": "a", "dst": "b"},
         {"type": "inverse", "log_n": 6, "src": "a", "dst": "c"},
         {"type": "pointwise", "log_n": 6, "src": "a", "src2": "a", "dst": "d"}]},
      {"op": "reset", "cycles": 5, "busy": True, "idle": 300},
      {"op": "apbr", "offset": "0", "expect": "424e5401"},
      {"op": "apbr", "offset": "10"}, {"op": "apbr", "offset": "14", "mask": "73"}, {"op": "apbr", "offset": "20"},
      {"op": "apbr", "offset": "28"}, {"op": "apbr", "offset": "2c"}, {"op": "apbr", "offset": "30"},
      {"op": "apbr", "offset": "40"}, {"op": "apbr", "offset": "44"}, {"op": "apbr", "offset": "48"}, {"op": "apbr", "offset": "70"},
      {"op": "irq", "level": 0, "cycles": 2},
      {"op": "ring", "base": "180000", "size": 4},
      {"op": "apbw", "offset": "10", "value": "1"},
      {"op": "jobs", "jobs": [
          {"type": "forward", "log_n": 6, "layout": 1, "src": "e", "dst": "f", "expect": "DONE"},
          {"type": "inverse", "log_n": 3, "src": "g", "dst": "h", "expect": "DONE"}]}])

# interrupt
case("interrupt", "IRQ_ENABLE, the job IRQ bit and W1C clearing of IRQ_STATUS", BUILD_W16, [20, 20, 10, 1, 28],
     {"a": buf(0x200000, 16, "random"), "b": buf(0x201000, 16), "c": buf(0x202000, 16), "d": buf(0x203000, 16),
      "e": buf(0x204000, 16), "f": buf(0x205000, 16), "n": buf(0x206000, 16, "random", [[2, "p"]])},
     [{"op": "jobs", "jobs": [{"type": "forward", "log_n": 4, "irq": 1, "src": "a", "dst": "b", "expect": "DONE"}]},
      {"op": "apbw", "offset": "44", "value": "1"},
      {"op": "irq", "level": 1, "cycles": 10},
      {"op": "apbw", "offset": "40", "value": "6"},
      {"op": "irq", "level": 1, "cycles": 10},
      {"op": "apbw", "offset": "40", "value": "1"},
      {"op": "irq", "level": 0, "cycles": 10},
      {"op": "apbr", "offset": "40"},
      {"op": "jobs", "jobs": [{"type": "forward", "log_n": 4, "irq": 0, "src": "a", "dst": "c", "expect": "DONE"}]},
      {"op": "apbw", "offset": "44", "value": "2"},
      {"op": "jobs", "jobs": [{"type": "forward", "log_n": 4, "root": "half", "src": "a", "dst": "d", "expect": "BAD_ROOT"}]},
      {"op": "irq", "level": 1, "cycles": 10},
      {"op": "apbw", "offset": "40", "value": "2"},
      {"op": "irq", "level": 0, "cycles": 10},
      {"op": "apbw", "offset": "44", "value": "7"},
      {"op": "jobs", "jobs": [{"type": "inverse", "log_n": 4, "irq": 1, "src": "a", "dst": "e", "expect": "DONE"},
                              {"type": "forward", "log_n": 4, "irq": 1, "src": "n", "dst": "f", "expect": "NON_CANONICAL"}]},
      {"op": "apbw", "offset": "40", "value": "1"},
      {"op": "irq", "level": 1, "cycles": 10},
      {"op": "apbw", "offset": "44", "value": "1"},
      {"op": "irq", "level": 0, "cycles": 10},
      {"op": "apbw", "offset": "40", "value": "2"},
      {"op": "apbr", "offset": "40"}])

# ring wrap and enable
wrap_bufs = {"src": buf(0x200000, 8, "random")}
wrap_steps = []
k = 0
for batch in (3, 3, 2, 3, 1):
    jobs = []
    for _ in range(batch):
        name = "d%d" % k
        wrap_bufs[name] = buf(0x210000 + 0x1000 * k, 1 << (1 + k % 3))
        jobs.append({"type": "forward" if k % 2 == 0 else "inverse", "log_n": 1 + k % 3, "layout": k % 2, "src": "src", "dst": name, "expect": "DONE"})
        k += 1
    wrap_steps.append({"op": "jobs", "jobs": jobs})
case("ring_wrap", "a four-entry ring used several times round, descriptors rewritten while the block is idle",
     {"lanes": 2, "log_onchip": 4, "field_w": 32}, [20, 10, 25, 1, 29], wrap_bufs, wrap_steps, ring={"base": "100000", "size": 4})
case("enable_gate", "queued jobs wait for CTRL.ENABLE", BUILD_W256, [20, 10, 10, 1, 30],
     {"a": buf(0x200000, 16, "random"), "b": buf(0x201000, 16), "c": buf(0x202000, 16)},
     [{"op": "jobs", "wait": False, "jobs": [{"type": "forward", "log_n": 4, "src": "a", "dst": "b", "expect": "DONE"},
                                             {"type": "inverse", "log_n": 4, "src": "a", "dst": "c", "expect": "DONE"}]},
      {"op": "idle", "cycles": 3000},
      {"op": "check"},
      {"op": "apbw", "offset": "10", "value": "1"},
      {"op": "wait"}], enable=False)

# performance
perf_bufs = {"a": buf(0x400000, 4096, "random"), "s": buf(0x500000, 4096)}
for i in range(6):
    perf_bufs["b%d" % i] = buf(0x600000 + 0x40000 * i, 4096)
case("perf_l4_o12", "six back-to-back 2^12-point forward jobs at four lanes, then one job alone",
     {"lanes": 4, "log_onchip": 12, "field_w": 256}, [150, 20, 20, 1, 31], perf_bufs,
     [{"op": "jobs", "jobs": [{"type": "forward", "log_n": 12, "layout": i % 2, "src": "a", "dst": "b%d" % i, "expect": "DONE"} for i in range(6)]},
      {"op": "period", "first": 2, "last": 5, "max": 7000},
      {"op": "apbw", "offset": "74", "value": "1"},
      {"op": "cycles", "label": "single_start"},
      {"op": "jobs", "wait": False, "jobs": [{"type": "forward", "log_n": 12, "src": "a", "dst": "s", "expect": "DONE"}]},
      {"op": "statwait"},
      {"op": "cycles", "label": "single_done"},
      {"op": "show", "offset": "60", "label": "perf_cycles"},
      {"op": "show", "offset": "68", "label": "perf_lane_ops"},
      {"op": "wait"}], final_check=False)


def random_case(name, build, config, seed, batches, n_pool=6):
    log_onchip = build["log_onchip"]
    n = 1 << log_onchip
    stride = max(0x1000, 32 * n)
    bufs = {"p%d" % i: buf(0x200000 + stride * i, n, "random") for i in range(n_pool)}
    case(name, "random jobs over a shared pool of buffers, so that jobs read and overwrite each other's results",
         build, config, bufs, [{"op": "random", "pool": sorted(bufs), "batches": batches, "batch": 5, "seed": seed}])


random_case("random_w256_o6_l1", {"lanes": 1, "log_onchip": 6, "field_w": 256}, [30, 10, 15, 1, 40], 40, 10)
random_case("random_w16_o6_l2", {"lanes": 2, "log_onchip": 6, "field_w": 16}, [150, 20, 20, 1, 41], 41, 12)
random_case("random_w64_o5_l4", {"lanes": 4, "log_onchip": 5, "field_w": 64}, [5, 5, 35, 1, 42], 42, 12)
random_case("random_w32_o7_l4", {"lanes": 4, "log_onchip": 7, "field_w": 32}, [60, 30, 10, 1, 43], 43, 8)

case("overlap_in_job", "source and destination of one resident job overlapping in several ways",
     {"lanes": 2, "log_onchip": 6, "field_w": 256}, [40, 20, 20, 1, 44],
     {"big": buf(0x200000, 256, "random"), "x": buf(0x210000, 64, "random")},
     [{"op": "jobs", "jobs": [{"type": "forward", "log_n": 5, "src": "big", "dst": "big", "dst_offset": 512, "expect": "DONE"}]},
      {"op": "jobs", "jobs": [{"type": "inverse", "log_n": 6, "layout": 1, "src": "big", "src_offset": 2048, "dst": "big", "dst_offset": 1024, "expect": "DONE"}]},
      {"op": "jobs", "jobs": [{"type": "pointwise", "log_n": 6, "src": "big", "src2": "big", "src2_offset": 64, "dst": "big", "dst_offset": 128, "expect": "DONE"}]},
      {"op": "jobs", "jobs": [{"type": "forward", "log_n": 6, "coset": 1, "layout": 1, "src": "x", "dst": "x", "expect": "DONE"}]}])

case("append_while_busy", "RING_HEAD advanced while earlier jobs run, with dependent jobs across the appends",
     {"lanes": 1, "log_onchip": 6, "field_w": 256}, [150, 20, 20, 1, 45],
     {"a": buf(0x200000, 64, "random"), "b": buf(0x202000, 64), "c": buf(0x204000, 64), "d": buf(0x206000, 64),
      "e": buf(0x208000, 64), "f": buf(0x20a000, 64, "random"), "g": buf(0x20c000, 64)},
     [{"op": "jobs", "wait": False, "jobs": [{"type": "forward", "log_n": 6, "src": "a", "dst": "b", "expect": "DONE"}]},
      {"op": "poll", "offset": "14", "expect": "1", "mask": "1"},
      {"op": "jobs", "wait": False, "jobs": [{"type": "inverse", "log_n": 6, "src": "b", "dst": "c", "expect": "DONE"},
                                             {"type": "pointwise", "log_n": 6, "src": "c", "src2": "f", "dst": "d", "expect": "DONE"}]},
      {"op": "idle", "cycles": 50},
      {"op": "jobs", "wait": False, "jobs": [{"type": "forward", "log_n": 5, "layout": 1, "src": "d", "dst": "e", "expect": "DONE"},
                                             {"type": "forward", "log_n": 6, "src": "f", "dst": "g", "expect": "DONE"}]},
      {"op": "wait"}],
     expect_equal=[["a", "c"]])
case("disable_in_flight", "clearing CTRL.ENABLE with three jobs in flight lets them complete and fetches nothing more",
     {"lanes": 1, "log_onchip": 7, "field_w": 16}, [150, 20, 20, 1, 46],
     {"a": buf(0x200000, 128, "random"), "b": buf(0x210000, 128), "c": buf(0x220000, 128), "d": buf(0x230000, 128),
      "e": buf(0x240000, 128), "f": buf(0x250000, 128)},
     [{"op": "jobs", "wait": False, "jobs": [{"type": "forward", "log_n": 7, "src": "a", "dst": "b", "expect": "DONE"},
                                             {"type": "forward", "log_n": 7, "layout": 1, "src": "a", "dst": "c", "expect": "DONE"},
                                             {"type": "inverse", "log_n": 7, "src": "a", "dst": "d", "expect": "DONE"}]},
      {"op": "poll", "offset": "14", "expect": "30", "mask": "70"},
      {"op": "apbw", "offset": "10", "value": "0"},
      {"op": "jobs", "wait": False, "jobs": [{"type": "forward", "log_n": 7, "src": "a", "dst": "e"}]},
      {"op": "idle", "cycles": 200},
      {"op": "poll", "offset": "14", "expect": "0", "mask": "1"},
      {"op": "idle", "cycles": 2000},
      {"op": "statwait"},
      {"op": "check"},
      {"op": "apbw", "offset": "10", "value": "1"},
      {"op": "wait"}])
case("high_address", "ring and vectors above 4 GiB, with a descriptor fetch error reporting the upper address bits",
     {"lanes": 2, "log_onchip": 5, "field_w": 64}, [20, 20, 20, 1, 47],
     {"a": buf(0x8_0000_0000, 32, "random"), "b": buf(0xF_FFFF_0000, 32), "c": buf(0x1_0000_0000, 32), "d": buf(0x3_0000_1000, 32)},
     [{"op": "err", "slot": 2, "length": 128, "kind": "r", "resp": 2},
      {"op": "jobs", "jobs": [{"type": "forward", "log_n": 5, "src": "a", "dst": "b", "expect": "DONE"},
                              {"type": "inverse", "log_n": 5, "src": "b", "dst": "c", "expect": "DONE"},
                              {"type": "pointwise", "log_n": 5, "src": "c", "src2": "a", "dst": "d"}]},
      {"op": "errclear"},
      {"op": "apbw", "offset": "10", "value": "1"},
      {"op": "wait"}],
     ring={"base": "123400000", "size": 8}, expect_equal=[["a", "c"]])
for w in (256, 64, 16):
    case("mont_edge_w%d" % w, "pointwise products whose Montgomery sum lands just below and just above P times R",
         {"lanes": 2, "log_onchip": 6, "field_w": w}, [20, 20, 15, 1, 48],
         {"e": buf(0x200000, 128, "edge"), "z": buf(0x204000, 64)},
         [{"op": "jobs", "jobs": [{"type": "pointwise", "log_n": 6, "src": "e", "src2": "e", "src2_offset": 2048, "dst": "z", "expect": "DONE"}]}])

# write error on the last burst, then an in-place job and a job of another size
case("write_error_chain", "a write error on the last burst of a destination, followed at once by an in-place job and a job of another size",
     {"lanes": 2, "log_onchip": 6, "field_w": 256}, [40, 30, 15, 1, 50],
     {"a": buf(0x200000, 64, "random"), "b": buf(0x202840, 64), "c": buf(0x204000, 64, "random"),
      "d": buf(0x206000, 8, "random"), "e": buf(0x207000, 8), "f": buf(0x208840, 64), "g": buf(0x20a000, 64, "random"),
      "h": buf(0x20c000, 4, "random"), "k": buf(0x20d000, 4)},
     [{"op": "err", "buffer": "b", "element": 62, "kind": "w", "resp": 2},
      {"op": "err", "buffer": "f", "element": 62, "kind": "w", "resp": 3},
      {"op": "jobs", "jobs": [
          {"type": "forward", "log_n": 6, "src": "a", "dst": "b", "expect": "AXI_ERROR"},
          {"type": "inverse", "log_n": 6, "src": "c", "dst": "c", "expect": "DONE"},
          {"type": "forward", "log_n": 3, "layout": 1, "src": "d", "dst": "e", "expect": "DONE"}]},
      {"op": "jobs", "jobs": [
          {"type": "inverse", "log_n": 6, "layout": 1, "src": "a", "dst": "f", "expect": "AXI_ERROR"},
          {"type": "pointwise", "log_n": 6, "src": "g", "src2": "a", "dst": "g", "expect": "DONE"},
          {"type": "forward", "log_n": 2, "coset": 1, "src": "h", "dst": "k", "expect": "DONE"}]},
      {"op": "errclear"},
      {"op": "jobs", "jobs": [
          {"type": "forward", "log_n": 6, "src": "a", "dst": "b", "expect": "DONE"},
          {"type": "forward", "log_n": 6, "src": "a", "dst": "f", "expect": "DONE"}]}])

# several jobs writing one destination
same = {"s%d" % i: buf(0x200000 + 0x1000 * i, 4, "random") for i in range(6)}
same["big"] = buf(0x206000, 16, "random")
for i in range(6):
    same["d%d" % i] = buf(0x210000 + 0x1000 * i, 16)


def job(log_n, src, dst, offset=0, **kw):
    return dict({"type": "forward", "log_n": log_n, "src": src, "dst": dst, "dst_offset": offset, "expect": "DONE"}, **kw)


case("same_dst_order", "pairs and triples of small jobs from different sources to one destination, some overlapping only partly, under varied memory timing",
     {"lanes": 2, "log_onchip": 4, "field_w": 16}, [20, 1, 0, 1, 60], same,
     [{"op": "jobs", "jobs": [job(2, "s0", "d0"), job(2, "s1", "d0")]},
      {"op": "config", "args": [60, 60, 10, 1, 61]},
      {"op": "jobs", "jobs": [job(1, "s2", "d0", type="inverse"), job(2, "s3", "d0"), job(1, "s4", "d0", 64)]},
      {"op": "config", "args": [5, 1, 30, 1, 62]},
      {"op": "jobs", "jobs": [job(2, "s0", "d1"), job(2, "s1", "d1", 64), job(1, "s2", "d1", 128)]},
      {"op": "config", "args": [150, 40, 20, 1, 63]},
      {"op": "jobs", "jobs": [job(2, "s0", "d2", 64), dict(job(1, "s1", "d2", 64), type="pointwise", src2="s2"),
                              job(2, "s3", "d2", type="inverse", layout=1)]},
      {"op": "config", "args": [1, 60, 0, 1, 64]},
      {"op": "jobs", "jobs": [job(4, "big", "d3"), job(1, "s0", "d3", 128), job(2, "s1", "d3", 192)]},
      {"op": "config", "args": [30, 25, 15, 1, 65]},
      {"op": "jobs", "jobs": [job(1, "s0", "d4"), job(1, "s1", "d5"), job(1, "s2", "d4"), job(2, "s3", "d5"),
                              job(2, "s4", "d4", layout=1), job(1, "s5", "d5", 64), job(2, "s0", "d4", 64, coset=1)]},
      {"op": "config", "args": [10, 60, 0, 1, 66], "comment": "slow writes for the first job, fast ones for the second"},
      {"op": "jobs", "wait": False, "jobs": [job(2, "s1", "d5")]},
      {"op": "config", "args": [10, 1, 0, 1, 67]},
      {"op": "jobs", "jobs": [job(1, "s2", "d5", 64)]},
      {"op": "config", "args": [10, 60, 20, 1, 68]},
      {"op": "jobs", "wait": False, "jobs": [job(4, "big", "d3"), job(2, "s3", "d3", 256)]},
      {"op": "config", "args": [10, 1, 20, 1, 69]},
      {"op": "jobs", "jobs": [job(1, "s4", "d3", 320)]}])

# reset at points of a job's life
# the idle counts place each reset in the named phase of a job, with a memory without stalls so that the timing repeats
# memory contents at the reset points confirmed the last three points in a run of this case, and the first three are
# estimated
RESET_POINTS = [("descriptor fetch", 20), ("load", 330), ("compute", 900), ("store", 1700),
                ("wait for the last write response, just before the status write", 1825), ("status write", 1880)]
reset_bufs = {"a": buf(0x200000, 256, "random"), "m": buf(0x208000, 256), "s": buf(0x210000, 64, "random")}
reset_steps = [{"op": "jobs", "wait": False, "jobs": [job(8, "a", "m")]},
               {"op": "poll", "offset": "14", "expect": "1", "mask": "1"},
               {"op": "cycles", "label": "busy_seen"},
               {"op": "statwait"},
               {"op": "cycles", "label": "status_done"},
               {"op": "wait"}]
for i, (phase, idle) in enumerate(RESET_POINTS):
    reset_bufs["l%d" % i] = buf(0x220000 + 0x4000 * i, 256)
    reset_bufs["r%d" % i] = buf(0x240000 + 0x1000 * i, 64)
    reset_steps += [
        {"op": "jobs", "wait": False, "jobs": [job(8, "a", "l%d" % i, layout=i % 2)]},
        {"op": "reset", "cycles": 3 + i, "busy": True, "idle": idle, "comment": "reset during the " + phase},
        {"op": "apbr", "offset": "14", "mask": "73"},
        {"op": "apbr", "offset": "0"}, {"op": "apbr", "offset": "4"}, {"op": "apbr", "offset": "10"},
        {"op": "apbr", "offset": "20"}, {"op": "apbr", "offset": "24"}, {"op": "apbr", "offset": "28"},
        {"op": "apbr", "offset": "2c"}, {"op": "apbr", "offset": "30"}, {"op": "apbr", "offset": "40"},
        {"op": "apbr", "offset": "44"}, {"op": "apbr", "offset": "48"}, {"op": "apbr", "offset": "4c"},
        {"op": "apbr", "offset": "50"}, {"op": "apbr", "offset": "54"}, {"op": "apbr", "offset": "58"},
        {"op": "apbr", "offset": "60"}, {"op": "apbr", "offset": "64"}, {"op": "apbr", "offset": "68"},
        {"op": "apbr", "offset": "6c"}, {"op": "apbr", "offset": "70"},
        {"op": "irq", "level": 0, "cycles": 2},
        {"op": "ring", "base": "%x" % (0x100000 + 0x1000 * (i + 1)), "size": 3 + i},
        {"op": "apbw", "offset": "10", "value": "1"},
        {"op": "jobs", "jobs": [job(6, "s", "r%d" % i, type="inverse" if i % 2 else "forward")]}]
case("reset_points", "reset during the descriptor fetch, load, compute and store of a 2^8-point job, before and during its status write, each followed by an APB read in the first cycle, register checks, a new ring and a job",
     {"lanes": 1, "log_onchip": 8, "field_w": 16}, [150, 60, 0, 0, 70], reset_bufs, reset_steps)

# coset and plain jobs of different sizes back to back
for lanes, width in ((4, 64), (1, 16)):
    case("coset_mix_w%d_l%d" % (width, lanes), "coset, inverse coset and plain jobs of 2^8 to 2^10 points back to back, so that twiddle tables are built while other jobs compute",
         {"lanes": lanes, "log_onchip": 10, "field_w": width}, [60, 20, 15, 1, 75 + lanes],
         {"a": buf(0x200000, 1024, "random"), "b": buf(0x208000, 512, "random"), "c": buf(0x20c000, 256, "random"),
          "fa": buf(0x210000, 1024), "fb": buf(0x218000, 512), "fc": buf(0x21c000, 256), "gc": buf(0x21e000, 256),
          "ia": buf(0x220000, 1024), "ib": buf(0x228000, 512), "ic": buf(0x22c000, 256),
          "ka": buf(0x230000, 1024), "ja": buf(0x238000, 1024)},
         [{"op": "jobs", "jobs": [
             {"type": "forward", "log_n": 10, "src": "a", "dst": "fa", "expect": "DONE"},
             {"type": "forward", "log_n": 9, "coset": 1, "layout": 1, "src": "b", "dst": "fb", "expect": "DONE"},
             {"type": "inverse", "log_n": 10, "src": "fa", "dst": "ia", "expect": "DONE"},
             {"type": "inverse", "log_n": 9, "coset": 1, "coset_gen": "inverse", "layout": 1, "src": "fb", "dst": "ib", "expect": "DONE"},
             {"type": "forward", "log_n": 8, "coset": 1, "root_power": 3, "src": "c", "dst": "fc", "expect": "DONE"},
             {"type": "forward", "log_n": 8, "layout": 1, "src": "c", "dst": "gc", "expect": "DONE"},
             {"type": "inverse", "log_n": 8, "coset": 1, "coset_gen": "inverse", "root_power": 3, "src": "fc", "dst": "ic", "expect": "DONE"},
             {"type": "forward", "log_n": 10, "coset": 1, "layout": 1, "root_power": 5, "src": "a", "dst": "ka", "expect": "DONE"},
             {"type": "inverse", "log_n": 10, "coset": 1, "coset_gen": "inverse", "layout": 1, "root_power": 5, "src": "ka", "dst": "ja", "expect": "DONE"}]}],
         expect_equal=[["a", "ia"], ["b", "ib"], ["c", "ic"], ["a", "ja"]])

# non-canonical elements spread over bursts
case("non_canonical_spread", "non-canonical elements at the first and last index and spread over bursts that return out of order; the lowest index is reported",
     {"lanes": 2, "log_onchip": 8, "field_w": 256}, [150, 20, 20, 1, 80],
     {"a": buf(0x200000, 256, "random", [[0, "p"]]), "b": buf(0x208000, 256, "random", [[255, "max"]]),
      "c": buf(0x210c00, 256, "random", [[250, "p"], [131, "p"], [97, "max"], [200, "p+1"], [33, "p"]]),
      "x": buf(0x218000, 256, "random", [[150, "p"], [201, "max"]]), "y": buf(0x220000, 256, "random", [[120, "p"], [255, "p"]]),
      "e": buf(0x228000, 256, "random", [[255, "p"], [128, "max"], [129, "p"]]), "f": buf(0x230000, 2, "random", [[1, "p"]]),
      "g": buf(0x231000, 64, "random"),
      "da": buf(0x240000, 256), "db": buf(0x248000, 256), "dc": buf(0x250000, 256), "dx": buf(0x258000, 256),
      "de": buf(0x260000, 256), "df": buf(0x268000, 2), "dg": buf(0x269000, 64)},
     [{"op": "jobs", "jobs": [
         {"type": "forward", "log_n": 8, "src": "a", "dst": "da", "expect": "NON_CANONICAL"},
         {"type": "inverse", "log_n": 8, "src": "b", "dst": "db", "expect": "NON_CANONICAL"},
         {"type": "forward", "log_n": 8, "layout": 1, "src": "c", "dst": "dc", "expect": "NON_CANONICAL"}]},
      {"op": "jobs", "jobs": [
         {"type": "pointwise", "log_n": 8, "src": "x", "src2": "y", "dst": "dx", "expect": "NON_CANONICAL"},
         {"type": "inverse", "log_n": 8, "layout": 1, "src": "e", "dst": "de", "expect": "NON_CANONICAL"},
         {"type": "forward", "log_n": 1, "src": "f", "dst": "df", "expect": "NON_CANONICAL"},
         {"type": "forward", "log_n": 6, "src": "g", "dst": "dg", "expect": "DONE"}]}])

# read error while a job of another size is queued
case("read_error_queued", "a read error in the middle of a load while a job of another size is queued, a DECERR variant, then recovery",
     {"lanes": 1, "log_onchip": 8, "field_w": 256}, [150, 20, 20, 1, 90],
     {"a": buf(0x20f000, 256, "random"), "b": buf(0x212000, 256), "s": buf(0x216000, 32, "random"), "t": buf(0x217000, 32),
      "c": buf(0x220e00, 32, "random"), "d": buf(0x222000, 32), "u": buf(0x224000, 256, "random"), "v": buf(0x22c000, 256)},
     [{"op": "err", "buffer": "a", "element": 128, "kind": "r", "resp": 2},
      {"op": "err", "buffer": "c", "element": 16, "kind": "r", "resp": 3},
      {"op": "jobs", "jobs": [
          {"type": "forward", "log_n": 8, "src": "a", "dst": "b", "expect": "AXI_ERROR"},
          {"type": "inverse", "log_n": 5, "src": "s", "dst": "t", "expect": "DONE"}]},
      {"op": "jobs", "jobs": [
          {"type": "forward", "log_n": 5, "layout": 1, "src": "c", "dst": "d", "expect": "AXI_ERROR"},
          {"type": "forward", "log_n": 8, "coset": 1, "src": "u", "dst": "v", "expect": "DONE"}]},
      {"op": "errclear"},
      {"op": "jobs", "jobs": [
          {"type": "forward", "log_n": 8, "src": "a", "dst": "b", "expect": "DONE"},
          {"type": "forward", "log_n": 5, "layout": 1, "src": "c", "dst": "d", "expect": "DONE"}]}])

# abort at different moments
# the store points were found by reading the destination beats at several times in a run of this case
# long write latency widens the wait for the write responses
ABORT_STORE_IDLE = 1975
ABORT_RESPONSE_IDLE = 2150
case("abort_moments", "abort with a job loading, storing or waiting for write responses, with the queue idle and twice in a row, each followed by a job",
     {"lanes": 1, "log_onchip": 8, "field_w": 16}, [150, 200, 0, 1, 100],
     {"a": buf(0x200000, 256, "random"), "m": buf(0x208000, 256), "b1": buf(0x210000, 256), "b2": buf(0x218000, 256),
      "b3": buf(0x220000, 256), "b4": buf(0x228000, 256), "b5": buf(0x230000, 256),
      "s": buf(0x238000, 64, "random"), "r1": buf(0x23a000, 64), "r2": buf(0x23c000, 64), "r3": buf(0x23e000, 64), "r4": buf(0x240000, 64),
      "b6": buf(0x248000, 256), "r5": buf(0x250000, 64)},
     [{"op": "jobs", "wait": False, "jobs": [job(8, "a", "m")]},
      {"op": "poll", "offset": "14", "expect": "1", "mask": "1"},
      {"op": "cycles", "label": "busy_seen"},
      {"op": "statwait"},
      {"op": "cycles", "label": "status_done"},
      {"op": "wait"},
      {"op": "jobs", "wait": False, "jobs": [job(8, "a", "b1")]},
      {"op": "abort", "in_flight": 1, "idle": 250, "comment": "abort while loading"},
      {"op": "show", "offset": "48", "label": "last_status_after_load_abort"},
      {"op": "apbw", "offset": "40", "value": "7"},
      {"op": "apbw", "offset": "10", "value": "1"},
      {"op": "jobs", "jobs": [job(6, "s", "r1")]},
      {"op": "jobs", "wait": False, "jobs": [job(8, "a", "b2", type="inverse", layout=1)]},
      {"op": "abort", "in_flight": 1, "idle": ABORT_STORE_IDLE, "comment": "abort while storing"},
      {"op": "show", "offset": "48", "label": "last_status_after_store_abort"},
      {"op": "apbw", "offset": "40", "value": "7"},
      {"op": "apbw", "offset": "10", "value": "1"},
      {"op": "jobs", "jobs": [job(6, "s", "r2", type="inverse")]},
      {"op": "jobs", "wait": False, "jobs": [job(8, "a", "b6", type="inverse", layout=1)]},
      {"op": "abort", "in_flight": 1, "idle": ABORT_RESPONSE_IDLE, "comment": "abort while waiting for the write responses"},
      {"op": "show", "offset": "48", "label": "last_status_after_response_abort"},
      {"op": "apbw", "offset": "40", "value": "7"},
      {"op": "apbw", "offset": "10", "value": "1"},
      {"op": "jobs", "jobs": [job(6, "s", "r5")]},
      {"op": "apbw", "offset": "10", "value": "2", "comment": "abort with the queue idle"},
      {"op": "check"},
      {"op": "apbr", "offset": "14", "mask": "73"},
      {"op": "apbw", "offset": "10", "value": "1"},
      {"op": "jobs", "jobs": [job(6, "s", "r3", layout=1)]},
      {"op": "jobs", "wait": False, "jobs": [job(8, "a", "b3"), job(8, "a", "b4", coset=1), job(8, "a", "b5", type="inverse")]},
      {"op": "abort", "in_flight": 3, "idle": 100, "writes": 2, "comment": "abort twice in a row"},
      {"op": "show", "offset": "48", "label": "last_status_after_double_abort"},
      {"op": "apbw", "offset": "10", "value": "2"},
      {"op": "apbr", "offset": "14", "mask": "73"},
      {"op": "apbw", "offset": "40", "value": "7"},
      {"op": "apbw", "offset": "10", "value": "1"},
      {"op": "jobs", "jobs": [job(6, "s", "r4", coset=1)]}])

# rings of two and three entries
small_bufs = {"src": buf(0x200000, 32, "random")}
small_steps = []
k = 0


def small_job(k):
    log_n = 1 + (k // 2) % 4
    name = "d%d" % k
    small_bufs[name] = buf(0x210000 + 0x1000 * k, 1 << log_n)
    return {"type": "forward" if k % 3 else "inverse", "log_n": log_n, "layout": k % 2, "coset": int(k % 4 == 3),
            "src": "d%d" % (k - 1) if k % 2 else "src", "dst": name, "expect": "DONE"}


for _ in range(5):
    small_steps.append({"op": "jobs", "jobs": [small_job(k)]})
    k += 1
small_steps += [{"op": "apbw", "offset": "10", "value": "0"}, {"op": "ring", "base": "180000", "size": 3},
                {"op": "apbw", "offset": "10", "value": "1"}]
for batch in (2, 2, 1, 2, 2, 1, 2):
    jobs = []
    for _ in range(batch):
        jobs.append(small_job(k))
        k += 1
    small_steps.append({"op": "jobs", "jobs": jobs})
case("small_rings", "a two-entry ring holding one job and a three-entry ring holding two, each wrapped several times with jobs reading earlier results",
     {"lanes": 2, "log_onchip": 5, "field_w": 64}, [40, 20, 20, 1, 110], small_bufs, small_steps, ring={"base": "100000", "size": 2})

# pointwise jobs reading the previous destination
case("pointwise_chain", "pointwise jobs whose second source is the destination of the job before, chained with transforms",
     {"lanes": 2, "log_onchip": 6, "field_w": 256}, [150, 30, 20, 1, 120],
     {"a": buf(0x200000, 64, "random"), "b": buf(0x202000, 64, "random"), "x": buf(0x204000, 64, "random"),
      "fa": buf(0x206000, 64), "fb": buf(0x208000, 64), "c": buf(0x20a000, 64), "d": buf(0x20c000, 64),
      "e": buf(0x20e000, 64), "f": buf(0x210000, 64), "g": buf(0x212000, 64), "h": buf(0x214000, 64, "random"),
      "i": buf(0x216000, 64), "j": buf(0x218000, 16), "k": buf(0x21a000, 64, "random"), "m": buf(0x21c000, 64, "random")},
     [{"op": "jobs", "jobs": [
         {"type": "forward", "log_n": 6, "src": "a", "dst": "fa", "expect": "DONE"},
         {"type": "forward", "log_n": 6, "layout": 1, "src": "b", "dst": "fb", "expect": "DONE"},
         {"type": "pointwise", "log_n": 6, "src": "fa", "src2": "fb", "dst": "c", "expect": "DONE"},
         {"type": "inverse", "log_n": 6, "src": "c", "dst": "d", "expect": "DONE"},
         {"type": "pointwise", "log_n": 6, "src": "x", "src2": "d", "dst": "e", "expect": "DONE"},
         {"type": "forward", "log_n": 6, "coset": 1, "src": "e", "dst": "f", "expect": "DONE"},
         {"type": "pointwise", "log_n": 6, "src": "f", "src2": "f", "dst": "g", "expect": "DONE"}]},
      {"op": "jobs", "comment": "second source overlapping the previous destination only partly", "jobs": [
         {"type": "forward", "log_n": 5, "src": "a", "dst": "h", "expect": "DONE"},
         {"type": "pointwise", "log_n": 6, "src": "x", "src2": "h", "dst": "i", "expect": "DONE"},
         {"type": "inverse", "log_n": 5, "layout": 1, "src": "b", "dst": "m", "dst_offset": 1024, "expect": "DONE"},
         {"type": "pointwise", "log_n": 4, "src": "x", "src2": "m", "src2_offset": 768, "dst": "j", "expect": "DONE"},
         {"type": "forward", "log_n": 6, "src": "a", "dst": "k", "expect": "DONE"},
         {"type": "pointwise", "log_n": 6, "src": "x", "src2": "k", "dst": "k", "expect": "DONE"}]}])

# two-lane performance
# the specification sets no period for two lanes, so the bound is an upper limit and not a target
# it adds the issue cycles of one job, a load and a store that overlap nothing at 80% ready, and the read and write
# latency
TWO_LANE_ISSUE = (1 << 11) * 12 // 2
TWO_LANE_MOVE = 2 * (1 << 12) // 2 * 5 // 4
TWO_LANE_BOUND = TWO_LANE_ISSUE + TWO_LANE_MOVE + 150 + 20
perf_two_lane_bufs = {"a": buf(0x400000, 4096, "random")}
for i in range(5):
    perf_two_lane_bufs["b%d" % i] = buf(0x600000 + 0x40000 * i, 4096)
case("perf_l2_o12", "five back-to-back 2^12-point forward jobs at two lanes; the period is printed, bounded by %d cycles "
     "(%d issue cycles plus a load and a store of %d beats at 80%% ready and the latencies), which is not a target" % (TWO_LANE_BOUND, TWO_LANE_ISSUE, 2048),
     {"lanes": 2, "log_onchip": 12, "field_w": 256}, [150, 20, 20, 1, 130], perf_two_lane_bufs,
     [{"op": "jobs", "jobs": [job(12, "a", "b%d" % i, layout=i % 2) for i in range(5)]},
      {"op": "period", "first": 2, "last": 4, "max": TWO_LANE_BOUND}], final_check=False)
