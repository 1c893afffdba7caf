#!/usr/bin/env python3

import json
import os

OUT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
SUFFIX = "_wreorder"
ORDER_CASES = [
    "same_dst_order",
    "mixed_stream",
    "write_error_chain",
    "overlap_in_job",
    "append_while_busy",
    "fs_ordering",
]


# the case files are generated, so change the tables here and run the script again
def write(name, case):
    case = dict(case, generated_by="dv/model/make_order_cases.py")
    with open(os.path.join(OUT, name + ".json"), "w") as handle:
        json.dump(case, handle, indent=1)
        handle.write("\n")


def with_write_order(config):
    if len(config) != 5:
        raise SystemExit("config %s already names a write order" % config)
    return config + [1]


# each ordering case is copied with the memory's write order mode turned on in every
# config line
def variant(name):
    with open(os.path.join(OUT, name + ".json")) as handle:
        case = json.load(handle)
    case.pop("generated_by", None)
    case["description"] = case["description"] + ", with writes answered out of order across IDs"
    case["config"] = with_write_order(case["config"])
    for step in case["steps"]:
        if step["op"] == "config":
            step["args"] = with_write_order(step["args"])
    write(name + SUFFIX, case)


def buf(addr, n, fill=None):
    spec = {"addr": "%x" % addr, "n": n}
    if fill:
        spec["fill"] = fill
    return spec


def overtake_case():
    # the first job of each pair writes its own part of the shared destination slowly, so a
    # later job that ignored the order rule would be free to write first
    buffers = {
        "sa": buf(0x200000, 64, "random"),
        "sc": buf(0x202000, 32, "random"),
        "d": buf(0x210000, 96),
        "e": buf(0x212000, 64),
        "f": buf(0x214000, 64, "random"),
        "g": buf(0x216000, 64),
    }
    steps = [
        {"op": "delay", "buffer": "d", "element": 0, "length": 48 * 32, "kind": "w", "cycles": 3000},
        {"op": "jobs", "comment": "partly shared destination and source, then a job reading both results", "jobs": [
            {"type": "forward", "log_n": 6, "src": "sa", "dst": "d", "expect": "DONE"},
            {"type": "forward", "log_n": 5, "layout": 1, "src": "sa", "src_offset": 32 * 32,
             "dst": "d", "dst_offset": 48 * 32, "expect": "DONE"},
            {"type": "inverse", "log_n": 6, "src": "d", "dst": "e", "expect": "DONE"},
        ]},
        {"op": "delayclear"},
        {"op": "delay", "buffer": "f", "element": 48, "length": 16 * 32, "kind": "w", "cycles": 2500},
        {"op": "jobs", "comment": "one source, the later destination below the earlier one", "jobs": [
            {"type": "inverse", "log_n": 5, "src": "sc", "dst": "f", "dst_offset": 32 * 32, "expect": "DONE"},
            {"type": "forward", "log_n": 5, "coset": 1, "src": "sc", "dst": "f", "dst_offset": 16 * 32,
             "expect": "DONE"},
            {"type": "pointwise", "log_n": 6, "src": "f", "src2": "sa", "dst": "g", "expect": "DONE"},
        ]},
    ]
    write("dst_overtake" + SUFFIX, {
        "description": "two jobs in flight with partly shared destinations and sources, the earlier "
                       "one's writes answered 2,500 to 3,000 cycles late, and a third job reading both",
        "build": {"lanes": 2, "log_onchip": 6, "field_w": 16},
        "seed": 811,
        "config": [40, 20, 10, 1, 81, 1],
        "ring": {"base": "100000", "size": 16},
        "buffers": buffers,
        "steps": steps,
    })


def main():
    for name in ORDER_CASES:
        variant(name)
    overtake_case()


if __name__ == "__main__":
    main()
