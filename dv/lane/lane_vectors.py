#!/usr/bin/env python3

import argparse
import random

DIT, DIF, SCALE = 0, 1, 2


def lane_model(mode, a, b, w, p, width):
    r_inv = pow(1 << width, -1, p)
    if mode == DIT:
        t = b * w * r_inv % p
        return (a + t) % p, (a - t) % p
    if mode == DIF:
        return (a + b) % p, (a - b) * w * r_inv % p
    return a * w * r_inv % p, 0


def main():
    parser = argparse.ArgumentParser(description="Write the butterfly lane test vectors.")
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--modulus", type=lambda text: int(text, 0), required=True)
    parser.add_argument("--random", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    p = args.modulus
    rng = random.Random(args.seed)
    edges = [0, 1, 2, p - 2, p - 1, (p - 1) // 2, (p + 1) // 2, (1 << args.width) % p]
    operands = []
    for a in edges:
        for b in edges:
            for w in edges:
                operands.append((a, b, w))
    for _ in range(args.random):
        operands.append(tuple(rng.randrange(p) for _ in range(3)))

    # one vector a line: mode, a, b, w and the two expected outputs, in hex
    digits = (args.width + 3) // 4
    with open(args.out, "w") as out:
        for mode in (DIT, DIF, SCALE):
            for a, b, w in operands:
                x, y = lane_model(mode, a, b, w, p, args.width)
                fields = [f"{value:0{digits}x}" for value in (a, b, w, x, y)]
                out.write(f"{mode} " + " ".join(fields) + "\n")


if __name__ == "__main__":
    main()
