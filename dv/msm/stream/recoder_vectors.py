#!/usr/bin/env python3
"""Vectors for the recoder bench: items, and per pass the accumulation items expected."""

import argparse
import os
import random


def recode(s, c, windows):
    """Signed digits of the interface specification's Method, low window first."""
    digits = []
    carry = 0
    for w in range(windows):
        v = ((s >> (c * w)) & ((1 << c) - 1)) + carry
        if v > 1 << (c - 1):
            digits.append(v - (1 << c))
            carry = 1
        else:
            digits.append(v)
            carry = 0
    if carry:
        raise ValueError(f"scalar {s:#x} carries out of window {windows - 1}")
    if sum(d << (c * w) for w, d in enumerate(digits)) != s:
        raise ValueError(f"digits of {s:#x} do not sum to it")
    return digits


def edge_scalars(c, bits, modulus):
    """Scalars that reach the extreme digits and the longest carry chains."""
    half = 1 << (c - 1)
    top = bits - 1
    mask = (1 << top) - 1
    windows = (top + c - 1) // c
    threshold = sum(half << (c * w) for w in range(windows)) & mask
    values = [
        0, 1, modulus - 1, modulus - 2, half, half + 1, half - 1, (1 << c) - 1, 1 << c,
        threshold, threshold + 1, threshold - 1, mask, mask - 1,
        sum(((1 << c) - 1) << (c * w) for w in range(windows)) & mask,
        sum((half + 1) << (c * w) for w in range(windows)) & mask,
    ]
    # every window at 2^(c-1) with one window above it, so the carry runs through the rest
    for w in range(windows):
        values.append((threshold + (1 << (c * w))) & mask)
        values.append((threshold - (1 << (c * w))) & mask)
    return [v for v in values if 0 <= v < modulus]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--window-bits", type=int, required=True)
    parser.add_argument("--windows-per-pass", type=int, required=True)
    parser.add_argument("--scalar-modulus", type=lambda v: int(v, 0), required=True)
    parser.add_argument("--field-w", type=int, default=64)
    parser.add_argument("--count", type=int, default=300)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    c = args.window_bits
    k = args.windows_per_pass
    modulus = args.scalar_modulus
    bits = modulus.bit_length()
    windows = (bits + 1 + c - 1) // c
    passes = (windows + k - 1) // k
    rng = random.Random(args.seed)

    scalars = edge_scalars(c, bits, modulus)
    while len(scalars) < args.count:
        scalars.append(rng.randrange(modulus))
    rng.shuffle(scalars)
    items = []
    for s in scalars:
        inf = rng.randrange(16) == 0
        x = 0 if inf else rng.getrandbits(args.field_w)
        y = 0 if inf else rng.getrandbits(args.field_w)
        items.append((inf, x, y, s))

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "items.txt"), "w") as f:
        f.write(f"{len(items)} {passes}\n")
        for inf, x, y, s in items:
            f.write(f"{int(inf)} {x:x} {y:x} {s:x}\n")
    total = 0
    for p in range(passes):
        with open(os.path.join(args.out, f"pass{p}.txt"), "w") as f:
            lines = []
            for index, (inf, x, y, s) in enumerate(items):
                digits = recode(s, c, windows)
                for w in range(p * k, min(p * k + k, windows)):
                    d = digits[w]
                    if d != 0 and not inf:
                        lines.append(f"{index} {w - p * k} {abs(d) - 1:x} {int(d < 0)}\n")
            f.write(f"{len(lines)}\n")
            f.writelines(lines)
            total += len(lines)
    print(f"recoder vectors: c {c}, K {k}, W {windows}, {passes} passes, {len(items)} items, "
          f"{total} accumulation items")


if __name__ == "__main__":
    main()
