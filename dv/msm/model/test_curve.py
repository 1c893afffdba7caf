#!/usr/bin/env python3
"""Narrow test curves y^2 = x^3 + b for the MSM engine.

For a bit count n, q is the largest prime below 2^n with q = 1 mod 3, and b is the smallest positive
integer for which -b is not a cube modulo q. Then x^3 + b has no root, so the curve has no point of
order 2 and the complete addition formulas hold for every pair of points. The derivation uses the
model's own primality and cube tests, and galois checks the result. Run it to print the curves, or
under pytest to check them against the constants of the model.
"""

import galois

import msm_model as mm


def derive_curve(bits):
    q = (1 << bits) - 1
    q -= (q - 1) % 6
    while not mm.is_probable_prime(q):
        q -= 6
    b = 1
    while mm.cubic_has_root(q, b):
        b += 1
    return q, b


def galois_has_root(field, b):
    x = galois.Poly([1, 0], field=field)
    cubic = galois.Poly([1, 0, 0, b], field=field)
    return galois.gcd(cubic, pow(x, field.order, cubic) - x).degree > 0


def check_curve(q, b, bits):
    assert galois.is_prime(q)

    largest = galois.prev_prime((1 << bits) - 1)
    while largest % 3 != 1:
        largest = galois.prev_prime(largest - 1)
    assert largest == q

    field = galois.GF(q)
    for smaller in range(1, b):
        assert galois_has_root(field, smaller)
    assert not galois_has_root(field, b)
    assert galois.Poly([1, 0, 0, b], field=field).is_irreducible()


def test_curve_62():
    q, b = derive_curve(62)
    assert (q, b) == (0x3FFFFFFFFFFFFFC7, 2)
    assert (q, b) == (mm.TEST_CURVE["q"], mm.TEST_CURVE["b"])
    check_curve(q, b, 62)


def test_curve_61():
    q, b = derive_curve(61)
    assert (q, b) == (mm.TEST_CURVE_61["q"], mm.TEST_CURVE_61["b"])
    check_curve(q, b, 61)


def test_bls12_381_has_no_point_of_order_2():
    # galois factors q - 1 to find a primitive element unless it is given one, which takes too long at
    # 381 bits, and the root test needs none
    field = galois.GF(mm.BLS12_381["q"], primitive_element=2, verify=False)
    assert not mm.cubic_has_root(mm.BLS12_381["q"], mm.BLS12_381["b"])
    assert not galois_has_root(field, mm.BLS12_381["b"])


if __name__ == "__main__":
    for bits in (62, 61):
        q, b = derive_curve(bits)
        check_curve(q, b, bits)
        print("%d bits: q = 0x%x, b = %d" % (bits, q, b))
