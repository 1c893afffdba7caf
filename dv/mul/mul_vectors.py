#!/usr/bin/env python3

import argparse
import os
import random
import sys

BLS_P = 0x73EDA753299D7D483339D80809A1D80553BDA402FFFE5BFEFFFFFFFF00000001

SMALL_PRIMES = (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37, 41, 43, 47, 53, 59, 61, 67, 71)

ROUND_MIN_K = 8
MAX_WIDTH = 384
GAP_W = 8


def is_probable_prime(n):
    if n < 2:
        return False
    for p in SMALL_PRIMES:
        if n % p == 0:
            return n == p
    d = n - 1
    s = 0
    while d % 2 == 0:
        d //= 2
        s += 1
    for a in SMALL_PRIMES:
        x = pow(a, d, n)
        if x in (1, n - 1):
            continue
        for _ in range(s - 1):
            x = x * x % n
            if x == n - 1:
                break
        else:
            return False
    return True


def naf(x):
    """Non-adjacent form digits of x as lists of positive and negative positions."""
    positive, negative = [], []
    i = 0
    while x:
        if x & 1:
            if x & 2:
                negative.append(i)
                x += 1
            else:
                positive.append(i)
                x -= 1
        x >>= 1
        i += 1
    return positive, negative


def round_k(p):
    positive, negative = naf(p)
    k = ROUND_MIN_K
    while (1 << k) < len(positive) + len(negative) + 2:
        k += 1
    return k


def expected(a, b, p, width):
    return a * b * pow(1 << width, -1, p) % p


def reduction_terms(a, b, p, width):
    """Rows of the final tree as the hardware sums them.

    Returns the value before the conditional subtract, the top-column sum T and
    the dropped low-column sum in units of 2^(width-k).
    """
    r = 1 << width
    mask = r - 1
    q = -pow(p, -1, r) % r
    k = round_k(p)
    m = width - k
    ma = a * b
    mb = (ma & mask) * q & mask
    positive, negative = naf(p)

    rows = [ma]
    constant = 0
    for i in positive:
        rows.append(mb << i)
    for i in negative:
        rows.append((~mb & mask) << i)
        constant += (1 << i) - (1 << (i + width))
    constant %= 1 << (2 * width)
    rows.append(constant)

    top = sum((row >> m) & ((1 << k) - 1) for row in rows)
    low = sum(row & ((1 << m) - 1) for row in rows)
    tree = (sum(row >> m for row in rows) + (1 << k) - 1) % (1 << (width + k))
    before_subtract = tree >> k

    exact = ma + mb * p
    assert exact % r == 0
    assert before_subtract == exact >> width, "rounded carry differs from the exact one"
    assert low < r, "dropped columns reach column width"
    return before_subtract, top, low >> m


def boundary_pairs(p, width, rng, targets, tries):
    """Find (a, b) whose sum before the subtract equals each target."""
    r_inv = pow(1 << width, -1, p)
    found = []
    for target in targets:
        residue = target % p
        for _ in range(tries):
            a = rng.randrange(1, p)
            b = residue * (1 << width) * pow(a, -1, p) % p
            assert a * b * r_inv % p == residue
            before_subtract, _, _ = reduction_terms(a, b, p, width)
            if before_subtract == target:
                found.append((a, b))
                break
        else:
            sys.exit(f"no pair of {tries} tries reaches {target - p:+d} around the modulus")
    return found


def carry_pairs(p, width, rng, count, pool):
    """Pairs with the smallest and the largest dropped low-column carry."""
    scored = []
    for _ in range(pool):
        a = rng.randrange(p)
        b = rng.randrange(p)
        _, _, dropped = reduction_terms(a, b, p, width)
        scored.append((dropped, a, b))
    scored.sort()
    picks = scored[:count] + scored[-count:]
    return [(a, b) for _, a, b in picks]


def build(p, width, seed, random_count):
    rng = random.Random(seed)
    r = 1 << width
    pairs = []
    gaps = []

    # directed, back to back
    corners = [0, 1, p - 1]
    directed = [(x, y) for x in corners for y in corners]
    directed += [(2, 3), (p - 2, p - 1), (r % p, p - 1), (r % p, r % p)]
    directed += boundary_pairs(p, width, rng, [p + 1, p + 2, p + 3], 20000)
    directed += boundary_pairs(p, width, rng, [p - 1, p - 2, p - 3], 20000)
    directed += carry_pairs(p, width, rng, 8, 2000)
    pairs += directed
    gaps += [0] * len(directed)

    # random with bubbles
    for _ in range(random_count):
        pairs.append((rng.randrange(p), rng.randrange(p)))
        gaps.append(rng.choice([0, 0, 0, 1, 2, 3, 7]))

    # random, every cycle
    for _ in range(random_count):
        pairs.append((rng.randrange(p), rng.randrange(p)))
        gaps.append(0)

    return pairs, gaps


def write_hex(path, values, digits):
    with open(path, "w", encoding="ascii") as handle:
        for value in values:
            handle.write(f"{value:0{digits}x}\n")


def main():
    parser = argparse.ArgumentParser(
        description="Write the operand and result files of the Montgomery multiplier testbench.")
    parser.add_argument("outdir", help="folder for the hex files")
    parser.add_argument("--width", type=int, default=256)
    parser.add_argument("--modulus", type=lambda s: int(s, 0), default=BLS_P)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=1500, help="pairs in each random block")
    args = parser.parse_args()

    p = args.modulus
    width = args.width
    if width % 8 or not 16 <= width <= MAX_WIDTH:
        sys.exit(f"width {width} is not a multiple of 8 between 16 and {MAX_WIDTH}")
    if p % 2 == 0 or not p < 1 << (width - 1):
        sys.exit(f"modulus {p:#x} must be odd and below 2^{width - 1}")
    if not is_probable_prime(p):
        sys.exit(f"modulus {p:#x} is not prime")

    pairs, gaps = build(p, width, args.seed, args.random)

    # every vector again through the column model
    for a, b in pairs:
        reduction_terms(a, b, p, width)

    os.makedirs(args.outdir, exist_ok=True)
    digits = MAX_WIDTH // 4
    write_hex(os.path.join(args.outdir, "a.hex"), [a for a, _ in pairs], digits)
    write_hex(os.path.join(args.outdir, "b.hex"), [b for _, b in pairs], digits)
    write_hex(os.path.join(args.outdir, "c.hex"), [expected(a, b, p, width) for a, b in pairs], digits)
    write_hex(os.path.join(args.outdir, "gap.hex"), gaps, GAP_W // 4)
    write_hex(os.path.join(args.outdir, "count.hex"), [len(pairs)], 8)
    print(f"{len(pairs)} vectors, width {width}, modulus {p:#x}, k {round_k(p)}")


if __name__ == "__main__":
    main()
