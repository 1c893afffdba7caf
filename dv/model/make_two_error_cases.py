#!/usr/bin/env python3

import json
import os

OUT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
SLOT = 32
HOLD = 3000
FOUR_STEP = {"lanes": 2, "log_onchip": 6, "field_w": 16}
RESIDENT = {"lanes": 2, "log_onchip": 6, "field_w": 32}


# the case files are generated, so change the tables here and run the script again
def write(name, case):
    case = dict(case, generated_by="dv/model/make_two_error_cases.py")
    with open(os.path.join(OUT, name + ".json"), "w") as handle:
        json.dump(case, handle, indent=1)
        handle.write("\n")


def buf(addr, n, fill=None):
    spec = {"addr": "%x" % addr, "n": n}
    if fill:
        spec["fill"] = fill
    return spec


# every error rule covers one beat, and one rule of each job holds its error response back so
# that the first response to arrive comes from the burst requested second
# the rules follow the order of column and row batches at the ports of this design (rows of 32
# elements, column batches of 16 columns, row batches of four rows), which the specification
# leaves free, so a design that orders them otherwise fails the check that the bursts were
# overtaken and the rules must then move
def err(buffer, element, kind, resp, skip=0, delay=0, comment=None):
    step = {"op": "err", "buffer": buffer, "element": element, "kind": kind, "resp": resp}
    if skip:
        step["skip"] = skip
    if delay:
        step["delay"] = delay
    if comment:
        step["comment"] = comment
    return step


def case(name, description, build, seed, config, buffers, rules, job, after, overtake=True):
    steps = rules + [
        {"op": "jobs", "jobs": [dict(job, expect="AXI_ERROR", overtake=overtake)] + after},
        {"op": "errclear"},
        {"op": "jobs", "comment": "the same job again without errors", "jobs": [dict(job, expect="DONE")]},
    ]
    write(name, {
        "description": description,
        "build": build,
        "seed": seed,
        "config": config,
        "wait_cycles": 100000,
        "ring": {"base": "100000", "size": 16},
        "buffers": buffers,
        "steps": steps,
    })


def four_step_cases():
    # 2^8 points in two passes: the column pass reads the source and writes the destination,
    # and the row pass reads and writes the destination
    buffers = {
        "a": buf(0x200000, 256, "random"),
        "b": buf(0x204000, 256),
        "c": buf(0x208f00, 256, "random"),
        "s": buf(0x20c000, 16, "random"),
        "t": buf(0x20d000, 16),
    }
    forward = {"type": "forward", "log_n": 8, "layout": 1, "src": "a", "dst": "b"}
    after = [{"type": "inverse", "log_n": 4, "src": "s", "dst": "t", "expect": "DONE"}]
    config = [150, 30, 10, 1, 91]

    case("fse_two_err_col_reads", "two failing source reads in the column pass of a two-pass job, the first "
         "requested answered last", FOUR_STEP, 901, config, buffers,
         [err("a", 0, "r", 2, delay=HOLD), err("a", 128, "r", 3)], forward, after)
    case("fse_two_err_row_reads", "two failing destination reads in the row pass of a two-pass job, the first "
         "requested answered last", FOUR_STEP, 902, config, buffers,
         [err("b", 0, "r", 3, delay=HOLD), err("b", 64, "r", 2)], forward, after)
    case("fse_two_err_col_read_write", "a failing write of the first column batch answered late and a failing "
         "source read of a later batch in the column pass", FOUR_STEP, 903, config, buffers,
         [err("b", 0, "w", 2, delay=HOLD), err("c", 16, "r", 3)], dict(forward, src="c"), after)
    case("fse_two_err_row_read_write", "a failing write of the first row answered late and a failing read of a "
         "later row in the row pass", FOUR_STEP, 904, config, buffers,
         [err("b", 0, "w", 3, skip=1, delay=HOLD), err("b", 128, "r", 2)], forward, after)


def resident_cases():
    buffers = {
        "a": buf(0x200000, 256, "random"),
        "b": buf(0x204000, 256, "random"),
        "d": buf(0x208000, 256),
        "s": buf(0x20c000, 8, "random"),
        "t": buf(0x20d000, 8),
    }
    config = [60, 20, 10, 1, 92]
    after = [{"type": "forward", "log_n": 3, "src": "s", "dst": "t", "expect": "DONE"}]
    build = dict(RESIDENT, log_onchip=8)

    case("two_err_reads", "two failing source reads of one resident job, the first requested answered last",
         build, 911, config, buffers, [err("a", 0, "r", 2, delay=HOLD), err("a", 128, "r", 3)],
         {"type": "inverse", "log_n": 8, "src": "a", "dst": "d"}, after)
    case("two_err_pointwise", "a failing read in each source of a resident pointwise job, the first "
         "requested answered last", build, 912, config, buffers,
         [err("a", 0, "r", 3, delay=HOLD), err("b", 128, "r", 2)],
         {"type": "pointwise", "log_n": 8, "src": "a", "src2": "b", "dst": "d"}, after)
    case("two_err_read_write", "a failing source read and a failing destination write of one resident job, "
         "where the read error ends the job before its first write", build, 913, config, buffers,
         [err("d", 0, "w", 3), err("a", 128, "r", 2, delay=HOLD)],
         {"type": "forward", "log_n": 8, "layout": 1, "src": "a", "dst": "d"}, after, overtake=False)


def main():
    four_step_cases()
    resident_cases()


if __name__ == "__main__":
    main()
