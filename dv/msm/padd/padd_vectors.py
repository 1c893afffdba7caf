#!/usr/bin/env python3
"""Point adder vectors: operand pairs and their sums from the reference model, or from
py_ecc's BLS12-381 G1 arithmetic for a share of the pairs."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import msm_model  # noqa: E402

GAP_W = 8
SOURCE_MODEL = 0
SOURCE_PY_ECC = 1

# case kinds and their weights in the random part
KINDS = (
    ("random", 30),
    ("double", 8),
    ("double_scaled", 8),
    ("negated", 8),
    ("identity", 8),
    ("chained", 24),
    ("scaled", 14),
)


def scale(field, point, rng):
    factor = rng.randrange(1, field.q)
    return tuple(field.mont_mul(c, factor) for c in point)


class Cases:
    def __init__(self, curve, field, rng):
        self.curve = curve
        self.field = field
        self.rng = rng
        self.sums = []

    def point(self):
        return self.curve.from_affine(*self.curve.random_point(self.rng))

    def earlier(self):
        if self.sums and self.rng.random() < 0.8:
            return self.rng.choice(self.sums)
        return scale(self.field, self.point(), self.rng)

    def identity(self):
        if self.rng.random() < 0.5:
            return self.curve.identity()
        return scale(self.field, self.curve.identity(), self.rng)

    def pair(self, kind):
        curve, rng = self.curve, self.rng
        if kind == "random":
            return self.point(), self.point()
        if kind == "double":
            p = self.point()
            return p, p
        if kind == "double_scaled":
            p = self.earlier()
            return p, scale(self.field, p, rng)
        if kind == "negated":
            p = self.earlier() if rng.random() < 0.5 else self.point()
            n = curve.neg(p)
            if rng.random() < 0.5:
                n = scale(self.field, n, rng)
            return (p, n) if rng.random() < 0.5 else (n, p)
        if kind == "identity":
            choice = rng.randrange(3)
            p = self.earlier()
            if choice == 0:
                return p, self.identity()
            if choice == 1:
                return self.identity(), p
            return self.identity(), self.identity()
        if kind == "chained":
            return self.earlier(), self.earlier()
        if kind == "scaled":
            return scale(self.field, self.point(), rng), scale(self.field, self.point(), rng)
        raise ValueError(kind)

    def directed(self):
        p = self.point()
        q = self.point()
        o = self.curve.identity()
        n = self.curve.neg(p)
        return [
            (o, o),
            (p, o),
            (o, p),
            (p, p),
            (p, n),
            (n, p),
            (p, q),
            (scale(self.field, p, self.rng), p),
            (p, scale(self.field, n, self.rng)),
            (scale(self.field, o, self.rng), q),
            (q, scale(self.field, o, self.rng)),
        ]


class PyEcc:
    """BLS12-381 G1 sums from py_ecc, in and out of the Montgomery form."""

    def __init__(self, field, width):
        from py_ecc import optimized_bls12_381 as bls

        self.bls = bls
        self.field = field
        self.q = field.q
        if bls.field_modulus != self.q:
            sys.exit("padd_vectors: py_ecc's BLS12-381 field is not the modulus given")
        self.r = (1 << width) % self.q
        self.r_inverse = pow(self.r, -1, self.q)

    def to_py_ecc(self, point):
        return tuple(self.bls.FQ(c * self.r_inverse % self.q) for c in point)

    def add(self, p1, p2):
        x, y, z = self.bls.add(self.to_py_ecc(p1), self.to_py_ecc(p2))
        # py_ecc marks infinity by z = 0 alone
        if z == self.bls.FQ.zero():
            return (0, self.r, 0)
        return tuple(int(c) * self.r % self.q for c in (x, y, z))


def projective_equal(q, a, b):
    ax, ay, az = a
    bx, by, bz = b
    if not any(a) or not any(b):
        return False
    return (ax * by - bx * ay) % q == 0 and (ax * bz - bx * az) % q == 0 and \
        (ay * bz - by * az) % q == 0


def gaps(rng, count, longest):
    """Runs issued every cycle, short idle gaps and a few gaps that drain the adder."""
    result = []
    while len(result) < count:
        choice = rng.random()
        if choice < 0.45:
            result += [0] * rng.randrange(8, 96)
        elif choice < 0.9:
            result += [rng.randrange(1, 8) for _ in range(rng.randrange(4, 32))]
        else:
            result.append(rng.randrange(longest // 2, longest))
    return result[:count]


def point_hex(point, width):
    x, y, z = point
    return format((z << (2 * width)) | (y << width) | x, "0{}x".format(3 * width // 4))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--modulus", type=lambda s: int(s, 0), required=True)
    parser.add_argument("--curve-b", type=int, required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--py-ecc-share", type=float, default=0.0,
                        help="share of the pairs whose sum comes from py_ecc")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    field = msm_model.Field(args.modulus, args.width)
    curve = msm_model.Curve(field, args.curve_b)
    py_ecc = PyEcc(field, args.width) if args.py_ecc_share > 0 else None
    cases = Cases(curve, field, rng)

    pairs = cases.directed()
    kinds = [kind for kind, _ in KINDS]
    weights = [weight for _, weight in KINDS]
    while len(pairs) < args.count:
        pairs.append(cases.pair(rng.choices(kinds, weights)[0]))
        if len(pairs) % 4 == 0:
            cases.sums.append(curve.add(*pairs[-1]))

    lines = {"p1": [], "p2": [], "sum": [], "source": []}
    sources = [0, 0]
    for index, (p1, p2) in enumerate(pairs):
        expected = curve.add(p1, p2)
        source = SOURCE_MODEL
        if py_ecc is not None and index % round(1 / args.py_ecc_share) == 0:
            independent = py_ecc.add(p1, p2)
            if not projective_equal(field.q, expected, independent):
                sys.exit("padd_vectors: the model and py_ecc disagree on pair {}".format(index))
            expected = independent
            source = SOURCE_PY_ECC
        for point in (p1, p2, expected):
            if any(c >= field.q or c < 0 for c in point) or not curve.on_curve(point):
                sys.exit("padd_vectors: pair {} has a point off the curve".format(index))
        lines["p1"].append(point_hex(p1, args.width))
        lines["p2"].append(point_hex(p2, args.width))
        lines["sum"].append(point_hex(expected, args.width))
        lines["source"].append("{:02x}".format(source))
        sources[source] += 1

    os.makedirs(args.out, exist_ok=True)
    for name, values in lines.items():
        with open(os.path.join(args.out, name + ".hex"), "w") as handle:
            handle.write("\n".join(values) + "\n")
    with open(os.path.join(args.out, "gap.hex"), "w") as handle:
        longest = (1 << GAP_W) - 1
        handle.write("\n".join("{:02x}".format(g) for g in gaps(rng, len(pairs), longest)) + "\n")
    with open(os.path.join(args.out, "count.hex"), "w") as handle:
        handle.write("{:08x}\n".format(len(pairs)))
    print("padd_vectors: {} pairs, {} from the model, {} from py_ecc".format(
        len(pairs), sources[SOURCE_MODEL], sources[SOURCE_PY_ECC]))


if __name__ == "__main__":
    main()
