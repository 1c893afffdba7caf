#!/usr/bin/env python3

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import msm_model  # noqa: E402


def write_words(path, words, width):
    digits = (width + 3) // 4
    with open(path, "w") as out:
        for word in words:
            out.write("%0*x\n" % (digits, word))


def write_points(prefix, points, width):
    for index, name in enumerate("xyz"):
        write_words(prefix + "_" + name + ".hex", [p[index] for p in points], width)


def random_affine(curve, rng):
    while True:
        x, y, _ = curve.random_point(rng)
        if y != 0:
            return x, y


def sched_vectors(build, rng, items, out):
    """Accumulation items, a quarter into one bucket, and the bucket sums that they leave."""
    curve = build.curve
    buckets = [curve.identity()] * (build.K * build.M)
    hot = rng.randrange(build.K * build.M)
    xs, ys, meta = [], [], []
    for index in range(items):
        address = hot if index % 4 == 0 else rng.randrange(build.K * build.M)
        if index % 8 == 1:
            address = rng.randrange(4)
        negative = rng.getrandbits(1)
        x, y = random_affine(curve, rng)
        point = curve.from_affine(x, y)
        if negative:
            point = curve.neg(point)
        buckets[address] = curve.add(buckets[address], point)
        xs.append(x)
        ys.append(y)
        meta.append(negative << 16 | address)
    write_words(os.path.join(out, "count.hex"), [items], 32)
    write_words(os.path.join(out, "item_x.hex"), xs, build.field_w)
    write_words(os.path.join(out, "item_y.hex"), ys, build.field_w)
    write_words(os.path.join(out, "item_meta.hex"), meta, 32)
    write_points(os.path.join(out, "bucket"), buckets, build.field_w)


def reduce_vectors(build, rng, out):
    """Bucket contents of every pass, the window results and the combination."""
    curve = build.curve
    contents = []
    results = [None] * build.W
    for pass_index in range(build.passes):
        for k in range(build.K):
            buckets = []
            for _ in range(build.M):
                choice = rng.randrange(8)
                if choice == 0:
                    buckets.append(curve.identity())
                else:
                    x, y = random_affine(curve, rng)
                    point = curve.from_affine(x, y)
                    if choice > 4:
                        x, y = random_affine(curve, rng)
                        point = curve.add(point, curve.from_affine(x, y))
                    buckets.append(point)
            contents.extend(buckets)
            window = pass_index * build.K + k
            if window < build.W:
                results[window] = build.window_result(buckets)
    write_points(os.path.join(out, "bucket"), contents, build.field_w)
    write_points(os.path.join(out, "window"), results, build.field_w)
    write_points(os.path.join(out, "result"), [build.combine(results)], build.field_w)


def main():
    parser = argparse.ArgumentParser(description="vectors of the scheduler and reducer benches")
    parser.add_argument("kind", choices=("sched", "reduce"))
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--field-w", type=int, default=msm_model.TEST_CURVE["width"])
    parser.add_argument("--modulus", type=lambda s: int(s, 0), default=msm_model.TEST_CURVE["q"])
    parser.add_argument("--curve-b", type=int, default=msm_model.TEST_CURVE["b"])
    parser.add_argument("--scalar-modulus", type=lambda s: int(s, 0), default=0xFFF1)
    parser.add_argument("--window-bits", type=int, default=4)
    parser.add_argument("--windows-per-pass", type=int, default=4)
    parser.add_argument("--reduce-segments", type=int, default=1)
    parser.add_argument("--items", type=int, default=400)
    args = parser.parse_args()

    build = msm_model.Build(args.field_w, args.modulus, args.curve_b, args.scalar_modulus,
                            args.window_bits, args.windows_per_pass, args.reduce_segments)
    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)
    if args.kind == "sched":
        sched_vectors(build, rng, args.items, args.out)
    else:
        reduce_vectors(build, rng, args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
