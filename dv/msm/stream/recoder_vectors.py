#!/usr/bin/env python3
"""Vectors for the recoder bench: items, and per pass the accumulation items of the model."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import msm_model  # noqa: E402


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
    build = msm_model.Build(field_w=msm_model.TEST_CURVE["width"], modulus=msm_model.TEST_CURVE["q"],
                            curve_b=msm_model.TEST_CURVE["b"], scalar_modulus=modulus,
                            window_bits=c, windows_per_pass=k, reduce_segments=1)
    bits = build.B
    windows = build.W
    passes = build.passes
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
    # the extreme digits must be among the vectors
    half = 1 << (c - 1)
    all_digits = [d for inf, x, y, s in items for d in build.recode(s)]
    top_digits = all_digits.count(half)
    low_digits = all_digits.count(1 - half)
    if not top_digits or not low_digits:
        raise SystemExit("vectors miss the digit 2^(c-1) or 1 - 2^(c-1)")
    total = 0
    for p in range(passes):
        with open(os.path.join(args.out, f"pass{p}.txt"), "w") as f:
            lines = []
            for index, (inf, x, y, s) in enumerate(items):
                digits = build.recode(s)
                for w in range(p * k, min(p * k + k, windows)):
                    d = digits[w]
                    if d != 0 and not inf:
                        lines.append(f"{index} {w - p * k} {abs(d) - 1:x} {int(d < 0)}\n")
            f.write(f"{len(lines)}\n")
            f.writelines(lines)
            total += len(lines)
    print(f"recoder vectors: c {c}, K {k}, W {windows}, {passes} passes, {len(items)} items, "
          f"{total} accumulation items, {top_digits} digits of 2^(c-1), {low_digits} of 1 - 2^(c-1)")


if __name__ == "__main__":
    main()
