#!/usr/bin/env python3

import argparse
import random
from pathlib import Path

BLS_P = 0x73EDA753299D7D483339D80809A1D80553BDA402FFFE5BFEFFFFFFFF00000001

# generator of the multiplicative group of each modulus
GENERATORS = {BLS_P: 7, 0x3001: 11, 0x7F000001: 3, 0x7FFFFFF900000001: 3}

SLOT_W = 256

# when the testbench cancels a stream
CANCEL_NONE = 0
CANCEL_STAGES = 1
CANCEL_BUILD = 2
CANCEL_READY = 3


def parse_args():
    parser = argparse.ArgumentParser(
        description="Write the requests of the twiddle unit testbench and the tables each must leave, "
                    "as $readmemh files.")
    parser.add_argument("--field-w", type=int, default=256)
    parser.add_argument("--modulus", type=lambda text: int(text, 0), default=BLS_P)
    parser.add_argument("--log-onchip", type=int, default=12)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    return parser.parse_args()


def two_adicity(p):
    k = 0
    while (p - 1) % (2 << k) == 0:
        k += 1
    return k


def bit_reverse(index, bits):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (index & 1)
        index >>= 1
    return result


class Field:
    def __init__(self, p, width):
        self.p = p
        self.r = (1 << width) % p
        self.generator = GENERATORS[p]

    def mont(self, x):
        return x * self.r % self.p

    def root(self, log_n):
        """Normal form of a primitive 2^log_n-th root of unity."""
        return pow(self.generator, (self.p - 1) >> log_n, self.p)


def stage_table(field, w, log_n, log_onchip):
    """Entry (1 << s) + j holds the Montgomery form of w_s^j."""
    table = {}
    for s in range(min(log_n, log_onchip)):
        w_s = pow(w, 1 << (log_n - 1 - s), field.p)
        for j in range(1 << s):
            table[(1 << s) + j] = field.mont(pow(w_s, j, field.p))
    return table


def batch_table(field, start, omega, log_onchip, batch, log_wrap, coset=1):
    """Entry {t, e} of a batch holds start * g^J * omega^(J * rev(e)), J = J0 + t,
    J0 = 8 (b mod 2^wrap), with g = 1 for a stream without coset factors."""
    column_bits = log_onchip - 3
    first = 8 * (batch % (1 << log_wrap))
    table = []
    for entry in range(1 << log_onchip):
        t, e = entry >> column_bits, entry & ((1 << column_bits) - 1)
        power = (first + t) * bit_reverse(e, column_bits)
        value = start * pow(coset, first + t, field.p) * pow(omega, power, field.p)
        table.append(field.mont(value % field.p))
    return table


def factor_table(field, start, step, log_n, log_onchip, bitrev):
    """Entry i, or rev(i) with bitrev, holds the Montgomery form of start * step^i."""
    bits = min(log_n, log_onchip)
    table = {}
    for i in range(1 << bits):
        entry = bit_reverse(i, bits) if bitrev else i
        table[entry] = field.mont(start * pow(step, i, field.p) % field.p)
    return table


def stage_factor_table(field, start, step, squares, log_n, log_onchip, bitrev):
    """Entry 2^(log_onchip - 1) + i, or + rev(i) with bitrev, holds start * S^i with S the
    step squared squares times."""
    base = 1 << (log_onchip - 1)
    table = factor_table(field, start, pow(step, 1 << squares, field.p), log_n, log_onchip,
                         bitrev)
    return {base + entry: value for entry, value in table.items()}


def make_cases(field, width, log_onchip, rng):
    p = field.p
    max_log_n = min(24, two_adicity(p), 3 * log_onchip - 6)
    cases = []

    def add(name, log_n, root_word, bad, factor=None, stage_buf=0, pre_squares=0, stream=None,
            stage_root=None, in_stage=0, factor_squares=0):
        case = {
            "name": name,
            "log_n": log_n,
            "root": root_word,
            "bad": bad,
            "stage_buf": stage_buf,
            "factor_en": 0,
            "factor_buf": 1 - stage_buf,
            "bitrev": 0,
            "start": 0,
            "step": 0,
            "slot": len(cases) % 4,
            "pre_squares": pre_squares,
            "stream_en": 0,
            "stream_squares": 0,
            "log_wrap": 0,
            "log_batches": 0,
            "cancel": CANCEL_NONE,
            "event_batch": 0,
            "late": 0,
            "in_stage": in_stage,
            "factor_squares": factor_squares,
            "stream_coset": 0,
        }
        if factor is not None:
            start, step, bitrev = factor
            case.update(factor_en=1, bitrev=bitrev, start=field.mont(start), step=field.mont(step))
            if not in_stage:
                case["factor"] = factor_table(field, start, step, log_n, log_onchip, bitrev)
        if not bad:
            w = field.root(log_n) if stage_root is None else stage_root
            case["stage"] = stage_table(field, w, log_n, log_onchip)
            if in_stage:
                # the start of a request with a stream goes to the stream alone
                table_start = 1 if stream is not None else start
                case["stage"].update(stage_factor_table(field, table_start, step, factor_squares,
                                                        log_n, log_onchip, bitrev))
        if stream is not None:
            case.update(stream_en=1, start=field.mont(stream["start"]), **stream["control"])
            coset = stream.get("coset")
            if coset is not None:
                case.update(stream_coset=1, step=field.mont(coset))
            if not bad:
                omega = pow(stream["root"], 1 << stream["control"]["stream_squares"], p)
                case["batches"] = [
                    batch_table(field, stream["start"], omega, log_onchip, b,
                                stream["control"]["log_wrap"], 1 if coset is None else coset)
                    for b in range(1 << stream["control"]["log_batches"])]
        cases.append(case)

    def good(log_n):
        return field.mont(field.root(log_n))

    def random_element():
        return rng.randrange(2, p)

    sizes = [n for n in (1, 2, 3, 5, log_onchip) if n <= min(max_log_n, log_onchip)]
    for n in sizes:
        add(f"good log_n {n}", n, good(n), False, stage_buf=n % 2)
    for n in sizes:
        bitrev = n % 2
        factor = (random_element(), random_element(), bitrev)
        add(f"good log_n {n} with factors, bitrev {bitrev}", n, good(n), False, factor,
            stage_buf=(n + 1) % 2)
    n = min(5, log_onchip)
    add(f"log_n {n} factors without bitrev", n, good(n), False, (1, field.root(n + 1), 0))
    add(f"log_n {n} factors with bitrev", n, good(n), False, (random_element(), 1, 1), 1)

    # bad roots
    add("log_n 1, root one", 1, field.mont(1), True)
    add("log_n 3, root equal to the modulus", 3, p, True)
    add("log_n 3, root modulus plus one", 3, p + 1, True, (2, 3, 0))
    add("log_n 2, root all ones", 2, (1 << width) - 1, True)
    # congruent to a good root, so only the range check can refuse them
    if field.mont(p - 1) + p < 1 << width:
        add("log_n 1, minus one plus the modulus", 1, field.mont(p - 1) + p, True)
    for n in (3, log_onchip):
        if good(n) + p < 1 << width:
            add(f"log_n {n}, good root plus the modulus", n, good(n) + p, True)
    if width < SLOT_W:
        add("log_n 3, bit above the field width", 3, good(3) | (1 << width), True)
        add("log_n 3, top slot bit", 3, good(3) | (1 << (SLOT_W - 1)), True)
    n = min(5, log_onchip)
    add(f"log_n {n}, root of half the order", n, good(n - 1), True)
    add(f"log_n {log_onchip}, root of half the order", log_onchip, good(log_onchip - 1), True)
    add(f"log_n {log_onchip}, root of order 2", log_onchip, field.mont(p - 1), True)
    add(f"log_n {log_onchip}, random root", log_onchip, field.mont(random_element()), True)
    add("log_n 3, root of a larger transform", 3, good(4), True, (2, 3, 1))
    add(f"log_n {log_onchip} after bad roots", log_onchip, good(log_onchip), False,
        (random_element(), random_element(), 1), 1)

    # stage tables of a pass, from the job's root squared down
    column_bits = log_onchip - 3
    for n in (log_onchip + 1, max_log_n):
        if n <= log_onchip or n > max_log_n:
            continue
        passes = 2 if n <= 2 * log_onchip - 3 else 3
        row_bits = n - (passes - 1) * column_bits
        add(f"row pass of a 2^{n} job, {n - row_bits} squares", row_bits, good(n), False,
            stage_buf=1, pre_squares=n - row_bits)
        add(f"column pass of a 2^{n} job, {n - column_bits} squares", column_bits, good(n),
            False, pre_squares=n - column_bits)
        add(f"row pass of a 2^{n} job, root of half the order", row_bits, good(n - 1), True,
            pre_squares=n - row_bits)
    if max_log_n >= 3:
        add("log_n 1 with 2 squares", 1, good(3), False, pre_squares=2)
        add("log_n 1 with 2 squares, root of order 4", 1, good(2), True, pre_squares=2)
        if good(3) + p < 1 << width:
            add("log_n 2 with 1 square, root not below the modulus", 2, good(3) + p, True,
                pre_squares=1)
        add("log_n 2 with 1 square, root equal to the modulus", 2, p, True, pre_squares=1)
    if log_onchip + 1 <= max_log_n:
        add(f"log_n {log_onchip} with 1 square", log_onchip, good(log_onchip + 1), False,
            pre_squares=1)

    # coset tables beside the stage tables, built from the step squared first
    column_bits = log_onchip - 3
    coset_sizes = sorted({n for n in (1, 2, column_bits, log_onchip - 1) if 1 <= n < log_onchip})
    for index, n in enumerate(coset_sizes):
        squares = (0, 1, 3, 5)[index % 4]
        add(f"coset table in the stage buffer, log_n {n}, {squares} squares", n, good(n), False,
            (random_element(), random_element(), 0), stage_buf=index % 2, in_stage=1,
            factor_squares=squares)
    n = coset_sizes[-1]
    add(f"coset table in the stage buffer, log_n {n}, start one, bitrev", n, good(n), False,
        (1, random_element(), 1), stage_buf=1, in_stage=1, factor_squares=2)
    if max_log_n > column_bits:
        add(f"coset table in the stage buffer, log_n {column_bits}, "
            f"{max_log_n - column_bits} squares of the root and the step", column_bits,
            good(max_log_n), False, (random_element(), random_element(), 0),
            pre_squares=max_log_n - column_bits, in_stage=1,
            factor_squares=max_log_n - column_bits)
    add("log_n 3, bad root with a coset table", 3, good(4), True,
        (random_element(), random_element(), 0), in_stage=1, factor_squares=1)

    # factor streams of column passes
    # a long pass is cut to its first batches, which the unit treats as a whole stream
    def column_pass(n, axis, inverse, log_batches=None, cancel=CANCEL_NONE, event_batch=0,
                    late=0, name="", coset=None):
        passes = 2 if n <= 2 * log_onchip - 3 else 3
        stride = n - axis * column_bits
        full = n - log_onchip
        control = {
            "stream_squares": column_bits * (axis - 1),
            "log_wrap": stride - 3,
            "log_batches": full if log_batches is None else min(full, log_batches),
            "cancel": cancel,
            "event_batch": event_batch,
            "late": late,
        }
        w = field.root(n)
        if inverse:
            w = pow(w, p - 2, p)
        start = pow(1 << n, p - 2, p) if inverse and axis == 1 else 1
        kind = "inverse" if inverse else "forward"
        label = (f"stream, {kind} axis {axis} of a {passes}-pass 2^{n} job, "
                 f"{1 << control['log_batches']} of {1 << full} batches{name}")
        stream = {"root": w, "start": start, "control": control}
        factor = None
        if coset is not None:
            # the coset table G^r, G = g^(2^(n - C)), sits beside the stage tables
            stream["coset"] = coset
            factor = (1, coset, 0)
            label += f", coset generator {coset:#x}"
        add(label, column_bits, field.mont(w), False, factor, pre_squares=n - column_bits,
            stream=stream, stage_buf=axis % 2, stage_root=pow(w, 1 << (n - column_bits), p),
            in_stage=int(coset is not None),
            factor_squares=n - column_bits if coset is not None else 0)
        return cases[-1]

    two_pass = min(log_onchip + 2, 2 * log_onchip - 3, max_log_n)
    three_pass = 2 * log_onchip - 2
    if two_pass > log_onchip:
        column_pass(two_pass, 1, False, late=1, name=", late use of batch 1")
        column_pass(two_pass, 1, True)
    if three_pass <= max_log_n:
        column_pass(three_pass, 2, False, log_batches=3)
        column_pass(three_pass, 1, True, log_batches=2)

    # coset streams, checked against g^J for several generators
    if two_pass > log_onchip:
        column_pass(two_pass, 1, False, coset=random_element())
        column_pass(two_pass, 1, True, coset=field.generator)
        column_pass(two_pass, 1, False, log_batches=1, coset=1, name=", generator one")
        column_pass(two_pass, 1, True, log_batches=1, coset=p - 1, name=", generator minus one")
    if three_pass <= max_log_n:
        column_pass(three_pass, 1, False, log_batches=2, coset=random_element())
        # a coset stream whose columns wrap, as on the second axis
        column_pass(three_pass, 2, True, log_batches=3, coset=random_element(),
                    name=", wrapping")
    if two_pass > log_onchip:
        n = two_pass
        column_pass(n, 1, False, log_batches=1, cancel=CANCEL_BUILD, event_batch=1,
                    name=", cancelled while batch 1 is built")
        add(f"log_n {log_onchip} after a cancelled stream", log_onchip, good(log_onchip), False)
        column_pass(n, 1, True, log_batches=1, cancel=CANCEL_READY, event_batch=0,
                    name=", cancelled while batch 0 is offered")
        add("log_n 5 after a cancelled stream", min(5, log_onchip), good(min(5, log_onchip)),
            False, stage_buf=1)
        column_pass(n, 1, False, log_batches=1, cancel=CANCEL_BUILD, event_batch=0,
                    name=", cancelled while batch 0 is built")
        add("log_n 3 after a cancelled stream", 3, good(3), False)
        column_pass(n, 1, False, log_batches=1, cancel=CANCEL_STAGES,
                    name=", cancelled in the stage tables")
        add(f"log_n {log_onchip} after a cancelled build", log_onchip, good(log_onchip), False,
            (random_element(), random_element(), 0), 1)
        column_pass(n, 1, True, log_batches=1, cancel=CANCEL_BUILD, event_batch=0,
                    coset=random_element(), name=", cancelled while batch 0 is built")
        add("log_n 3 after a cancelled coset stream", 3, good(3), False, stage_buf=1)
        case = column_pass(n, 1, False, name=", bad root")
        case["root"] = good(column_bits + 1)
        case["bad"] = True
        case.pop("stage")
        case.pop("batches")
        add(f"log_n {log_onchip} after a stream with a bad root", log_onchip, good(log_onchip),
            False, stage_buf=1)
    return cases


def write_words(path, words, digits):
    with open(path, "w", encoding="ascii") as handle:
        for word in words:
            handle.write(f"{word:0{digits}x}\n")


def main():
    args = parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(args.seed)
    field = Field(args.modulus, args.field_w)
    cases = make_cases(field, args.field_w, args.log_onchip, rng)
    entries = 1 << args.log_onchip

    # control word: slot, log_n, stage_buf, factor_en, factor_buf, bitrev, bad, factor_in_stage,
    # factor_squares, stream_coset
    # stream word: pre_squares, stream_en, stream_squares, log_wrap, log_batches, cancel,
    # batch of the cancel or late use, late use
    control = []
    stream = []
    batch_base = []
    batches = []
    stage = []
    factor = []
    for case in cases:
        stream.append(case["pre_squares"] | case["stream_en"] << 5 | case["stream_squares"] << 6
                      | case["log_wrap"] << 11 | case["log_batches"] << 16
                      | case["cancel"] << 21 | case["event_batch"] << 23 | case["late"] << 26)
        batch_base.append(len(batches) // entries)
        for table in case.get("batches", []):
            batches += table
        control.append(case["slot"] | case["log_n"] << 2 | case["stage_buf"] << 7
                       | case["factor_en"] << 8 | case["factor_buf"] << 9
                       | case["bitrev"] << 10 | int(case["bad"]) << 11
                       | case["in_stage"] << 12 | case["factor_squares"] << 13
                       | case["stream_coset"] << 18)
        table = case.get("stage", {})
        stage += [table.get(e, 0) for e in range(entries)]
        table = case.get("factor", {})
        factor += [table.get(e, 0) for e in range(entries)]
    write_words(out / "count.hex", [len(cases)], 8)
    write_words(out / "control.hex", control, 8)
    write_words(out / "root.hex", [c["root"] for c in cases], 64)
    write_words(out / "start.hex", [c["start"] for c in cases], 64)
    write_words(out / "step.hex", [c["step"] for c in cases], 64)
    write_words(out / "stage.hex", stage, 64)
    write_words(out / "factor.hex", factor, 64)
    write_words(out / "stream.hex", stream, 8)
    write_words(out / "batch_base.hex", batch_base, 8)
    write_words(out / "batches.hex", batches or [0], 64)
    with open(out / "cases.txt", "w", encoding="ascii") as handle:
        for index, case in enumerate(cases):
            handle.write(f"{index} {case['name']}\n")
    print(f"twiddle model: {len(cases)} cases, {len(batches) // entries} batch tables in {out}")


if __name__ == "__main__":
    main()
