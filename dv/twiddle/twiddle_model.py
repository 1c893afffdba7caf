#!/usr/bin/env python3
"""Expected twiddle tables for the twiddle unit testbench.

Writes the build requests and the tables that each one must leave in the
twiddle buffers, as $readmemh files, into the output folder.
"""

import argparse
import random
from pathlib import Path

BLS_P = 0x73EDA753299D7D483339D80809A1D80553BDA402FFFE5BFEFFFFFFFF00000001

# generator of the multiplicative group of each modulus
GENERATORS = {BLS_P: 7, 0x3001: 11, 0x7F000001: 3, 0x7FFFFFF900000001: 3}

SLOT_W = 256


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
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


def factor_table(field, start, step, log_n, log_onchip, bitrev):
    """Entry i, or rev(i) with bitrev, holds the Montgomery form of start * step^i."""
    bits = min(log_n, log_onchip)
    table = {}
    for i in range(1 << bits):
        entry = bit_reverse(i, bits) if bitrev else i
        table[entry] = field.mont(start * pow(step, i, field.p) % field.p)
    return table


def make_cases(field, width, log_onchip, rng):
    p = field.p
    max_log_n = min(24, two_adicity(p), 3 * log_onchip - 6)
    cases = []

    def add(name, log_n, root_word, bad, factor=None, stage_buf=0):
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
        }
        if factor is not None:
            start, step, bitrev = factor
            case.update(factor_en=1, bitrev=bitrev, start=field.mont(start), step=field.mont(step))
            case["factor"] = factor_table(field, start, step, log_n, log_onchip, bitrev)
        if not bad:
            w = field.root(log_n)
            case["stage"] = stage_table(field, w, log_n, log_onchip)
        cases.append(case)

    def good(log_n):
        return field.mont(field.root(log_n))

    def random_element():
        return rng.randrange(2, p)

    sizes = [n for n in (1, 2, 3, 5, log_onchip) if n <= max_log_n]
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
    add("log_n 5, root of half the order", 5, good(4), True)
    add(f"log_n {log_onchip}, root of half the order", log_onchip, good(log_onchip - 1), True)
    add(f"log_n {log_onchip}, root of order 2", log_onchip, field.mont(p - 1), True)
    add(f"log_n {log_onchip}, random root", log_onchip, field.mont(random_element()), True)
    add("log_n 3, root of a larger transform", 3, good(4), True, (2, 3, 1))
    add(f"log_n {log_onchip} after bad roots", log_onchip, good(log_onchip), False,
        (random_element(), random_element(), 1), 1)

    # transforms larger than the buffer square the root down first
    for n in range(log_onchip + 1, min(max_log_n, log_onchip + 2) + 1):
        add(f"log_n {n} above the buffer", n, good(n), False, (random_element(), 2, 1))
        add(f"log_n {n} above the buffer, bad root", n, good(n - 1), True)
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

    # control word: slot, log_n, stage_buf, factor_en, factor_buf, bitrev, bad
    control = []
    stage = []
    factor = []
    for case in cases:
        control.append(case["slot"] | case["log_n"] << 2 | case["stage_buf"] << 7
                       | case["factor_en"] << 8 | case["factor_buf"] << 9
                       | case["bitrev"] << 10 | int(case["bad"]) << 11)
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
    with open(out / "cases.txt", "w", encoding="ascii") as handle:
        for index, case in enumerate(cases):
            handle.write(f"{index} {case['name']}\n")
    print(f"twiddle model: {len(cases)} cases in {out}")


if __name__ == "__main__":
    main()
