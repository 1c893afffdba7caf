import random

import galois
import pytest
from py_ecc import optimized_bls12_381 as ecc

import msm_model as mm

R_BLS = mm.BLS12_381["r"]


@pytest.fixture(scope="module")
def bls():
    return mm.Build.default()


def narrow(scalar_modulus=0x3B, window_bits=4, windows_per_pass=4, reduce_segments=1):
    return mm.Build.narrow(scalar_modulus, window_bits, windows_per_pass, reduce_segments)


# py_ecc conversions


def to_ecc(build, point):
    x, y, inf = build.curve.to_affine(point)
    if inf:
        return ecc.Z1
    field = build.field
    return (ecc.FQ(field.from_mont(x)), ecc.FQ(field.from_mont(y)), ecc.FQ.one())


def from_ecc(build, point):
    if ecc.is_inf(point):
        return (0, 0, 1)
    x, y = ecc.normalize(point)
    return (build.field.to_mont(int(x)), build.field.to_mont(int(y)), 0)


def generator(build):
    x, y = mm.BLS12_381["generator"]
    return (build.field.to_mont(x), build.field.to_mont(y), 0)


def scaled(build, point, factor):
    field = build.field
    factor = field.to_mont(factor)
    return tuple(field.mont_mul(value, factor) for value in point)


# field


@pytest.mark.parametrize("curve", [mm.BLS12_381, mm.TEST_CURVE, mm.TEST_CURVE_61])
def test_montgomery(curve):
    field = mm.Field(curve["q"], curve["width"])
    q = field.q
    rng = random.Random(curve["width"])
    assert field.R == 1 << curve["width"]
    assert field.to_mont(1) == field.one == field.R % q
    for a, b in [(0, 0), (1, 1), (q - 1, q - 1), (q - 1, 1)] + [(rng.randrange(q), rng.randrange(q)) for _ in range(50)]:
        big_a, big_b = field.to_mont(a), field.to_mont(b)
        assert field.from_mont(big_a) == a
        assert field.mont_mul(big_a, big_b) * field.R % q == big_a * big_b % q
        assert field.from_mont(field.mont_mul(big_a, big_b)) == a * b % q
        if a:
            assert field.mont_mul(big_a, field.mont_inverse(big_a)) == field.one


def test_field_rejects_wide_modulus():
    with pytest.raises(ValueError):
        mm.Field(mm.TEST_CURVE["q"], 63)
    with pytest.raises(ValueError):
        mm.Field(1 << 40, 64)


# q = 5 mod 8, q - 1 with 2^32 as factor twice, and the 62-bit test prime (q = 3 mod 4)
@pytest.mark.parametrize("q, width", [(0x1000000008D, 48), (0x7FFFFFF900000001, 72), (0xFFFFFFFF00000001, 72),
                                      (mm.TEST_CURVE["q"], 64)])
def test_sqrt_matches_galois(q, width):
    field = mm.Field(q, width)
    gf = galois.GF(q)
    rng = random.Random(q)
    squares = 0
    for a in [0, 1, 2, q - 1] + [rng.randrange(q) for _ in range(60)]:
        root = field.sqrt(a)
        assert (root is not None) == bool(gf(a).is_square())
        if root is not None:
            squares += 1
            assert root * root % q == a
    assert squares > 10


def test_random_point_with_tonelli_shanks():
    q = 0xFFFFFFFF00000001
    assert q % 4 == 1
    b = next(b for b in range(1, 17) if not mm.cubic_has_root(q, b))
    curve = mm.Curve(mm.Field(q, 72), b)
    rng = random.Random(5)
    for _ in range(20):
        point = curve.random_point(rng)
        assert curve.affine_on_curve(*point)


# constants


def test_bls12_381_constants_match_py_ecc():
    assert mm.BLS12_381["q"] == ecc.field_modulus
    assert mm.BLS12_381["r"] == ecc.curve_order
    assert ecc.FQ(mm.BLS12_381["b"]) == ecc.b
    x, y = ecc.normalize(ecc.G1)
    assert mm.BLS12_381["generator"] == (int(x), int(y))


def test_default_build_derived_values(bls):
    assert (bls.B, bls.W, bls.M, bls.passes) == (255, 26, 512, 7)
    assert bls.caps() == 10 | 4 << 8 | 16 << 16 | 26 << 24
    assert bls.field_register() == 384 | 4 << 16
    assert bls.scalar_register() == 255


@pytest.mark.parametrize(
    "override",
    [
        {"field_w": 60},
        {"field_w": 392},
        {"field_w": 100},
        {"modulus": mm.BLS12_381["q"] + 2},
        {"curve_b": 0},
        {"curve_b": 17},
        {"curve_b": 1},
        {"scalar_modulus": R_BLS + 1},
        {"scalar_modulus": 1},
        {"scalar_modulus": 1 << 256},
        {"window_bits": 3},
        {"window_bits": 13},
        {"windows_per_pass": 0},
        {"windows_per_pass": 5},
        {"reduce_segments": 3},
        {"reduce_segments": 64},
        {"window_bits": 5, "reduce_segments": 32},
    ],
)
def test_build_rejects_parameters(override):
    with pytest.raises(ValueError):
        mm.Build.default(**override)


def test_build_accepts_range_ends():
    mm.Build.default(window_bits=6, reduce_segments=32)
    mm.Build.default(window_bits=4, windows_per_pass=1, reduce_segments=8, scalar_modulus=3)
    mm.Build.default(window_bits=12, scalar_modulus=(1 << 256) - 1)


# curve against py_ecc


def test_generator_on_curve(bls):
    curve = bls.curve
    g = curve.from_affine(*generator(bls))
    assert curve.on_curve(g)
    assert curve.is_identity(curve.scalar_mul(R_BLS, g))
    assert not curve.is_identity(curve.scalar_mul(R_BLS - 1, g))


def test_add_matches_py_ecc(bls):
    curve = bls.curve
    rng = random.Random(11)
    points = [curve.random_point(rng) for _ in range(12)]
    points += [from_ecc(bls, ecc.multiply(ecc.G1, rng.randrange(R_BLS))) for _ in range(4)]
    points.append((0, 0, 1))
    for first in points:
        for second in rng.sample(points, 4) + [first, (first[0], -first[1] % bls.modulus, first[2])]:
            p1 = curve.from_affine(*first)
            p2 = curve.from_affine(*second)
            total = curve.add(p1, p2)
            assert curve.on_curve(total)
            expected = ecc.add(to_ecc(bls, p1), to_ecc(bls, p2))
            assert ecc.eq(to_ecc(bls, total), expected)
            assert curve.eq(total, curve.from_affine(*from_ecc(bls, expected)))


def test_add_of_projective_operands(bls):
    curve = bls.curve
    rng = random.Random(12)
    for _ in range(10):
        p1 = scaled(bls, curve.from_affine(*curve.random_point(rng)), rng.randrange(1, bls.modulus))
        p2 = scaled(bls, curve.from_affine(*curve.random_point(rng)), rng.randrange(1, bls.modulus))
        total = curve.add(p1, p2)
        assert ecc.eq(to_ecc(bls, total), ecc.add(to_ecc(bls, p1), to_ecc(bls, p2)))
        double = curve.add(p1, p1)
        assert ecc.eq(to_ecc(bls, double), ecc.double(to_ecc(bls, p1)))


def test_identity_cases(bls):
    curve = bls.curve
    rng = random.Random(13)
    identity = curve.identity()
    assert identity == (0, bls.field.one, 0)
    assert curve.on_curve(identity)
    point = curve.from_affine(*curve.random_point(rng))
    assert curve.eq(curve.add(identity, point), point)
    assert curve.eq(curve.add(point, identity), point)
    assert curve.is_identity(curve.add(identity, identity))
    assert curve.is_identity(curve.add(point, curve.neg(point)))
    assert curve.from_affine(0, 0, 1) == identity


def test_add_is_algorithm_7(bls):
    """The representative must be the formula's own, so compare triples, not points."""
    curve = bls.curve
    field = bls.field
    q = bls.modulus
    b3 = 3 * mm.BLS12_381["b"]
    rng = random.Random(14)
    operands = [curve.from_affine(*curve.random_point(rng)) for _ in range(6)]
    operands = [scaled(bls, point, rng.randrange(1, q)) for point in operands] + [curve.identity()]
    for p1 in operands:
        for p2 in operands:
            x1, y1, z1 = (field.from_mont(value) for value in p1)
            x2, y2, z2 = (field.from_mont(value) for value in p2)
            x3 = ((x1 * y2 + x2 * y1) * (y1 * y2 - b3 * z1 * z2)
                  - b3 * (y1 * z2 + y2 * z1) * (x1 * z2 + x2 * z1)) % q
            y3 = ((y1 * y2 + b3 * z1 * z2) * (y1 * y2 - b3 * z1 * z2)
                  + 3 * b3 * x1 * x2 * (x1 * z2 + x2 * z1)) % q
            z3 = ((y1 * z2 + y2 * z1) * (y1 * y2 + b3 * z1 * z2)
                  + 3 * x1 * x2 * (x1 * y2 + x2 * y1)) % q
            assert curve.add(p1, p2) == (field.to_mont(x3), field.to_mont(y3), field.to_mont(z3))


def test_scalar_mul_matches_py_ecc(bls):
    curve = bls.curve
    rng = random.Random(15)
    g = curve.from_affine(*generator(bls))
    other = curve.from_affine(*curve.random_point(rng))
    for k in [0, 1, 2, 3, R_BLS - 1, R_BLS, R_BLS + 1] + [rng.randrange(R_BLS) for _ in range(4)]:
        for point in (g, other):
            expected = ecc.multiply(to_ecc(bls, point), k) if k else ecc.Z1
            assert ecc.eq(to_ecc(bls, curve.scalar_mul(k, point)), expected)


def test_msm_matches_py_ecc(bls):
    curve = bls.curve
    rng = random.Random(16)
    points = [from_ecc(bls, ecc.multiply(ecc.G1, rng.randrange(1, R_BLS))) for _ in range(3)]
    points += [curve.random_point(rng), (0, 0, 1)]
    scalars = [R_BLS - 1, 0, rng.randrange(R_BLS), 1, rng.randrange(R_BLS)]
    expected = ecc.Z1
    for point, s in zip(points, scalars):
        if s and not point[2]:
            expected = ecc.add(expected, ecc.multiply(to_ecc(bls, curve.from_affine(*point)), s))
    result = bls.msm(points, scalars)
    assert ecc.eq(to_ecc(bls, result), expected)
    assert curve.eq(bls.direct(points, scalars), result)
    assert bls.result_problems(mm.result_bytes(result), bls.direct(points, scalars)) == []


def test_msm_of_g1_multiples_is_a_g1_multiple(bls):
    curve = bls.curve
    rng = random.Random(17)
    g = generator(bls)
    multiples = [rng.randrange(R_BLS) for _ in range(4)]
    points = [from_ecc(bls, ecc.multiply(ecc.G1, k)) for k in multiples]
    scalars = [rng.randrange(R_BLS) for _ in range(4)]
    total = sum(k * s for k, s in zip(multiples, scalars)) % R_BLS
    assert curve.eq(bls.msm(points, scalars), curve.scalar_mul(total, curve.from_affine(*g)))


# curve against galois at narrow width


def galois_affine_add(gf, b, p1, p2):
    if p1 is None:
        return p2
    if p2 is None:
        return p1
    (x1, y1), (x2, y2) = p1, p2
    if x1 == x2 and y1 == -y2:
        return None
    if x1 == x2:
        slope = 3 * x1 * x1 / (2 * y1)
    else:
        slope = (y2 - y1) / (x2 - x1)
    x3 = slope * slope - x1 - x2
    return (x3, slope * (x1 - x3) - y1)


@pytest.mark.parametrize("curve_constants", [mm.TEST_CURVE, mm.TEST_CURVE_61])
def test_narrow_add_matches_galois(curve_constants):
    build = mm.Build.narrow(3, curve=curve_constants)
    curve = build.curve
    field = build.field
    gf = galois.GF(curve_constants["q"])
    rng = random.Random(curve_constants["q"])

    def to_gf(point):
        x, y, inf = curve.to_affine(point)
        return None if inf else (gf(field.from_mont(x)), gf(field.from_mont(y)))

    points = [curve.from_affine(*curve.random_point(rng)) for _ in range(8)] + [curve.identity()]
    for p1 in points:
        for p2 in points + [p1, curve.neg(p1)]:
            total = curve.add(p1, p2)
            assert curve.on_curve(total)
            assert to_gf(total) == galois_affine_add(gf, curve_constants["b"], to_gf(p1), to_gf(p2))


def test_eq_is_projective():
    build = narrow()
    curve = build.curve
    rng = random.Random(18)
    p1 = curve.from_affine(*curve.random_point(rng))
    p2 = curve.from_affine(*curve.random_point(rng))
    assert curve.eq(p1, scaled(build, p1, 12345))
    assert not curve.eq(p1, p2)
    assert not curve.eq(p1, curve.neg(p1))
    assert curve.eq((0, 7, 0), (0, 9, 0))
    assert not curve.eq(p1, curve.identity())
    assert not curve.eq(curve.identity(), p1)
    assert curve.to_affine(scaled(build, p1, 777)) == (p1[0], p1[1], 0)
    assert curve.to_affine(curve.identity()) == (0, 0, 1)


def test_on_curve_rejects():
    build = narrow()
    curve = build.curve
    rng = random.Random(19)
    x, y, _ = curve.random_point(rng)
    assert curve.on_curve((x, y, build.field.one))
    assert not curve.on_curve((x, (y + 1) % build.modulus, build.field.one))
    assert not curve.on_curve((0, 0, 0))
    assert not curve.on_curve((5, 1, 0))


def test_scalar_mul_is_linear():
    build = narrow()
    curve = build.curve
    rng = random.Random(20)
    point = curve.from_affine(*curve.random_point(rng))
    for _ in range(10):
        a = rng.randrange(1 << 70)
        b = rng.randrange(1 << 70)
        assert curve.eq(curve.scalar_mul(a + b, point),
                        curve.add(curve.scalar_mul(a, point), curve.scalar_mul(b, point)))
        assert curve.eq(curve.scalar_mul(-a, point), curve.neg(curve.scalar_mul(a, point)))


# recoding


@pytest.mark.parametrize("c", range(4, 13))
def test_recode_round_trip(c):
    rng = random.Random(c)
    half = 1 << (c - 1)
    for bits in list(range(2, 257, 7)) + [255, 256]:
        windows = -(-(bits + 1) // c)
        for s in [0, 1, (1 << bits) - 1, (1 << bits) - 2, 1 << (bits - 1)] + [rng.getrandbits(bits) for _ in range(5)]:
            digits = mm.recode(s, c, windows)
            assert len(digits) == windows
            assert all(-(half - 1) <= digit <= half for digit in digits)
            assert mm.compose(digits, c) == s


def test_recode_digits():
    assert mm.recode(0, 4, 3) == [0, 0, 0]
    assert mm.recode(8, 4, 2) == [8, 0]
    assert mm.recode(9, 4, 2) == [-7, 1]
    assert mm.recode(0xFF, 4, 3) == [-1, 0, 1]
    assert mm.recode(0x88, 4, 3) == [8, 8, 0]
    assert mm.recode(0x98, 4, 3) == [8, -7, 1]


def test_top_window_never_carries():
    for c in range(4, 13):
        for bits in range(2, 257):
            windows = -(-(bits + 1) // c)
            top = mm.recode((1 << bits) - 1, c, windows)[-1]
            assert top >= 0
    assert mm.recode(R_BLS - 1, 10, 26)[-1] >= 0


def test_recode_detects_lost_carry():
    # with ceil(B / c) windows instead of ceil((B + 1) / c), a full top window carries out
    with pytest.raises(ValueError):
        mm.recode(0xFFF, 4, 3)
    with pytest.raises(ValueError):
        mm.recode(1 << 12, 4, 3)
    assert mm.compose(mm.recode(0xFFF, 4, 4), 4) == 0xFFF


# pippenger

PIPPENGER_BUILDS = [
    (3, 4, 1, 1),
    (0x3B, 4, 4, 8),
    (0x3B, 5, 2, 2),
    (0xFFF, 4, 3, 4),
    (0xFFFFF, 12, 1, 32),
    (R_BLS, 4, 3, 8),
    (R_BLS, 7, 4, 16),
    (R_BLS, 10, 4, 16),
    ((1 << 256) - 1, 8, 2, 4),
    (0x1000000000000000000000000000000000000000000000000000000000000001, 6, 4, 1),
]


def build_name(params):
    return "b%d_c%d_k%d_s%d" % ((params[0].bit_length(),) + params[1:])


def corner_job(build, rng, n):
    curve = build.curve
    m = build.scalar_modulus
    points = [curve.random_point(rng) for _ in range(n)]
    scalars = [rng.randrange(m) for _ in range(n)]
    corners = [0, 1, m - 1, m - 2, (m - 1) // 2]
    for index in range(min(n, len(corners))):
        scalars[index] = corners[index]
    if n >= 4:
        points[3] = (0, 0, 1)
    if n >= 6:
        x, y, _ = points[4]
        points[5] = (x, -y % build.modulus, 0)
        scalars[5] = scalars[4]
    if n >= 8:
        points[7] = points[6]
    return points, scalars


@pytest.mark.parametrize("params", PIPPENGER_BUILDS, ids=build_name)
def test_msm_matches_direct(params):
    build = narrow(*params)
    rng = random.Random(sum(params))
    for n in (1, 2, 9, 20):
        points, scalars = corner_job(build, rng, n)
        result = build.msm(points, scalars)
        assert build.curve.on_curve(result)
        assert build.curve.eq(result, build.direct(points, scalars))


@pytest.mark.parametrize("params", PIPPENGER_BUILDS[:6], ids=build_name)
def test_single_point_jobs(params):
    build = narrow(*params)
    curve = build.curve
    rng = random.Random(21)
    point = curve.random_point(rng)
    m = build.scalar_modulus
    for s in (0, 1, 2, m - 1):
        result = build.msm([point], [s])
        assert curve.eq(result, curve.scalar_mul(s, curve.from_affine(*point)))
    assert curve.is_identity(build.msm([(0, 0, 1)], [m - 1]))


def test_cancelling_jobs_give_identity():
    build = narrow(R_BLS, 5, 2, 4)
    curve = build.curve
    rng = random.Random(22)
    point = curve.random_point(rng)
    negative = (point[0], -point[1] % build.modulus, 0)
    s = rng.randrange(R_BLS - 1)
    assert curve.is_identity(build.msm([point, negative], [s, s]))
    assert curve.is_identity(build.msm([point, point, negative], [s, 1, s + 1]))
    assert curve.is_identity(build.msm([point], [0]))
    assert curve.is_identity(build.msm([(0, 0, 1)] * 3, [1, 2, 3]))
    assert curve.is_identity(build.msm([point] * 3, [0, 0, 0]))


@pytest.mark.parametrize("params", [(0x3B, 4, 4, 1), (R_BLS, 6, 2, 4), (0xFFFFF, 12, 1, 32)])
def test_bucket_sums_by_definition(params):
    build = narrow(*params)
    curve = build.curve
    rng = random.Random(23)
    points, scalars = corner_job(build, rng, 24)
    digits = [build.recode(s) for s in scalars]
    for window in range(build.W):
        buckets = build.bucket_sums(points, scalars, window)
        assert len(buckets) == build.M
        for j in range(1, build.M + 1):
            expected = curve.identity()
            for point, item_digits in zip(points, digits):
                if abs(item_digits[window]) == j:
                    signed = curve.from_affine(*point)
                    expected = curve.add(expected, signed if item_digits[window] > 0 else curve.neg(signed))
            assert curve.eq(buckets[j - 1], expected)


@pytest.mark.parametrize("c, segments", [(4, 1), (4, 2), (4, 4), (4, 8), (6, 32), (10, 16)])
def test_window_result_by_definition(c, segments):
    build = narrow(0x3B, c, 1, segments)
    curve = build.curve
    rng = random.Random(c * 100 + segments)
    buckets = [curve.from_affine(*curve.random_point(rng)) for _ in range(build.M)]
    buckets[2] = curve.identity()
    expected = curve.identity()
    for j, bucket in enumerate(buckets, 1):
        expected = curve.add(expected, curve.scalar_mul(j, bucket))
    assert curve.eq(build.window_result(buckets), expected)


def test_passes_cover_every_window_once():
    for c in range(4, 13):
        for k in range(1, 5):
            for m in (3, 0x3B, R_BLS, (1 << 256) - 1):
                build = narrow(m, c, k, 1)
                windows = [w for p in range(build.passes) for w in build.pass_windows(p)]
                assert windows == list(range(build.W))


def test_acc_adds():
    build = narrow(0xFFF, 4, 4, 1)
    points = [(build.field.one, build.field.one, 0), (0, 0, 1), (build.field.one, build.field.one, 0)]
    assert build.acc_adds(points, [0xFFF, 0xFFF, 0x808]) == 2 + 2
    assert build.acc_adds(points, [0, 5, 0]) == 0


# memory formats


def test_point_bytes_layout():
    data = mm.point_bytes(0x0102, 0x0304, 0)
    assert len(data) == 128
    assert data[0:2] == b"\x02\x01" and data[64:66] == b"\x04\x03"
    assert not any(data[2:64]) and not any(data[66:])
    infinity = mm.point_bytes(0, 0, 1)
    assert infinity[48] == 1 and sum(infinity) == 1
    with pytest.raises(ValueError):
        mm.point_bytes(1 << 384, 0, 0)


def test_scalar_and_result_bytes():
    assert mm.scalar_bytes(R_BLS) == R_BLS.to_bytes(32, "little")
    point = (0x11, 0x22, 0x33)
    data = mm.result_bytes(point)
    assert len(data) == 192 and data[0] == 0x11 and data[64] == 0x22 and data[128] == 0x33
    assert mm.parse_result(data, 64) == point
    assert mm.parse_result(data[:64] + (1 << 64 | 0x22).to_bytes(64, "little") + data[128:], 64) == point


def test_result_problems():
    build = narrow()
    curve = build.curve
    rng = random.Random(24)
    point = curve.from_affine(*curve.random_point(rng))
    other = curve.from_affine(*curve.random_point(rng))
    q = build.modulus
    assert build.result_problems(mm.result_bytes(point), scaled(build, point, 9)) == []
    assert build.result_problems(mm.result_bytes((0, 5, 0)), curve.identity()) == []
    assert build.result_problems(mm.result_bytes(point), other)
    assert build.result_problems(mm.result_bytes((point[0] + q, point[1], point[2])))
    assert build.result_problems(mm.result_bytes((point[0] | 1 << 64, point[1], point[2])))
    assert build.result_problems(mm.result_bytes((1, 5, 0)))
    assert build.result_problems(mm.result_bytes((0, 0, 0)))


def test_descriptor_round_trip():
    data = mm.descriptor_bytes(7, 0x1080, 0x2040, 0x3100, irq=1, status=5, err_addr=9, err_index=3)
    assert len(data) == 64
    desc = mm.parse_descriptor(data)
    assert (desc["opcode"], desc["irq"], desc["n"], desc["points"], desc["scalars"], desc["result"]) == (
        1, 1, 7, 0x1080, 0x2040, 0x3100)
    assert data[4:20] == mm.status_bytes(5, 9, 3)
    assert int.from_bytes(data[0:4], "little") == 0x101


# check rules


def test_desc_bad_rules():
    def bad(**fields):
        args = dict(n=4, points=0x1000, scalars=0x2000, result=0x3000)
        args.update(fields)
        return mm.desc_bad(mm.descriptor_bytes(**args))

    assert bad() == []
    assert bad(n=1) == [] and bad(n=1 << 26) == []
    assert bad(status=0xFFFFFFFF, err_addr=1, err_index=7) == []
    assert bad(opcode=0) == ["opcode"] and bad(opcode=2) == ["opcode"] and bad(opcode=0xFF) == ["opcode"]
    assert bad(ctrl_reserved=1) == ["ctrl_reserved"] and bad(ctrl_reserved=1 << 22) == ["ctrl_reserved"]
    assert bad(reserved=b"\0" * 15 + b"\x80") == ["reserved"] and bad(reserved=b"\x01") == ["reserved"]
    assert bad(n=0) == ["n"] and bad(n=(1 << 26) + 1) == ["n"] and bad(n=0xFFFFFFFF) == ["n"]
    assert bad(points=0x1040) == ["points_align"] and bad(points=0x1080) == []
    assert bad(scalars=0x2020) == ["scalars_align"] and bad(scalars=0x2040) == []
    assert bad(result=0x3080) == ["result_align"] and bad(result=0x3100) == []


def test_non_canonical_rules():
    for build in (narrow(), mm.Build.default()):
        q = build.modulus
        width = build.field_w
        m = build.scalar_modulus
        good = mm.point_bytes(q - 1, q - 1, 0)
        assert build.non_canonical(good, m - 1) == (False, False)
        assert build.non_canonical(mm.point_bytes(0, 0, 1), 0) == (False, False)
        assert build.non_canonical(good, m) == (False, True)
        assert build.non_canonical(good, (1 << 256) - 1) == (False, True)
        assert build.non_canonical(mm.point_bytes(q, 0, 0), 0) == (True, False)
        assert build.non_canonical(mm.point_bytes(0, q, 0), m) == (True, True)
        assert build.non_canonical(mm.point_bytes(1, 0, 1), 0) == (True, False)
        assert build.non_canonical(mm.point_bytes(0, 1, 1), 0) == (True, False)
        assert build.non_canonical((q - 1, 5, 0), 0) == (False, False)
        assert build.non_canonical((q, 5, 0), 0) == (True, False)
        assert build.non_canonical((0, 5, 1), 0) == (True, False)
        for beat, bit in [(0, 511), (0, 385), (1, 384), (1, 511), (0, width), (1, width)]:
            if beat == 0 and bit == 384:
                continue
            stray = bytearray(good)
            stray[64 * beat + bit // 8] |= 1 << (bit % 8)
            assert build.non_canonical(bytes(stray), 0) == (True, False), (beat, bit)
        assert build.scalar_bad(mm.scalar_bytes(m)) and not build.scalar_bad(mm.scalar_bytes(m - 1))


def test_job_status():
    build = narrow()
    rng = random.Random(25)
    m = build.scalar_modulus
    points = [mm.point_bytes(*build.curve.random_point(rng)) for _ in range(8)]
    scalars = [rng.randrange(m) for _ in range(8)]
    descriptor = mm.descriptor_bytes(6, 0x1000, 0x2000, 0x3000)
    assert build.job_status(descriptor, points, scalars) == (mm.DONE, 0)
    assert build.job_status(mm.descriptor_bytes(6, 0x1000, 0x2000, 0x3010), points, scalars) == (mm.BAD_DESC, 0)

    late = list(scalars)
    late[6] = m
    assert build.job_status(descriptor, points, late) == (mm.DONE, 0)

    mixed_points = list(points)
    mixed_scalars = list(scalars)
    mixed_points[4] = mm.point_bytes(0, 1, 1)
    mixed_scalars[2] = m
    assert build.job_status(descriptor, mixed_points, mixed_scalars) == (mm.NON_CANONICAL, 2 | mm.ERR_INDEX_SCALAR)
    mixed_points[2] = mm.point_bytes(build.modulus, 0, 0)
    assert build.job_status(descriptor, mixed_points, mixed_scalars) == (
        mm.NON_CANONICAL, 2 | mm.ERR_INDEX_SCALAR | mm.ERR_INDEX_POINT)
    mixed_scalars[2] = 0
    assert build.job_status(descriptor, mixed_points, mixed_scalars) == (mm.NON_CANONICAL, 2 | mm.ERR_INDEX_POINT)


def test_status_word():
    assert mm.status_word(mm.AXI_ERROR, 1, mm.RESP_DECERR) == 4 | 1 << 4 | 3 << 5
    assert mm.unpack_status(mm.status_word(mm.AXI_ERROR, 0, mm.RESP_SLVERR)) == {
        "code": 4, "channel": 0, "resp": 2, "reserved": 0}
    assert mm.err_index_word((1 << 26) - 1, True, True) == 0xC3FFFFFF


# identity representation


@pytest.mark.parametrize("which", ["narrow", "bls"])
def test_identity_sums_have_x_zero(which, bls):
    build = bls if which == "bls" else narrow()
    curve = build.curve
    rng = random.Random(26)
    for _ in range(5):
        point = scaled(build, curve.from_affine(*curve.random_point(rng)), rng.randrange(1, build.modulus))
        for total in (curve.add(point, curve.neg(point)), curve.add(curve.identity(), curve.identity()),
                      curve.add((0, rng.randrange(1, build.modulus), 0), curve.identity())):
            assert total[0] == 0 and total[2] == 0 and total[1] != 0


# jobs in memory


def test_run_job_done():
    build = narrow(R_BLS, 5, 2, 4)
    curve = build.curve
    rng = random.Random(27)
    points, scalars = corner_job(build, rng, 11)
    memory = mm.Memory()
    descriptor = build.place_job(memory, 0x40, 0x10000, points, 0x20040, scalars, 0x30000, irq=1)
    assert mm.parse_descriptor(memory.read_bytes(0x40, 64)) == mm.parse_descriptor(descriptor)
    outcome = build.run_job(memory, 0x40)
    assert (outcome.status, outcome.err_index) == (mm.DONE, 0)
    expected = build.direct(points, scalars)
    assert build.result_problems(memory.read_bytes(0x30000, 192), expected) == []
    assert memory.read_bytes(0x44, 16) == mm.status_bytes(mm.DONE)
    assert outcome.acc_adds == build.acc_adds(points, scalars)


def test_run_job_errors():
    build = narrow()
    rng = random.Random(28)
    points, scalars = corner_job(build, rng, 5)
    memory = mm.Memory()
    memory.write_bytes(0x30000, b"\xa5" * 192)
    raw = [mm.point_bytes(*p) for p in points]
    raw[4] = raw[4][:100] + b"\x01" + raw[4][101:]
    build.place_job(memory, 0x80, 0x10000, raw, 0x20000, scalars, 0x30000)
    outcome = build.run_job(memory, 0x80)
    assert (outcome.status, outcome.err_index) == (mm.NON_CANONICAL, 4 | mm.ERR_INDEX_POINT)
    assert memory.read_bytes(0x84, 16) == mm.status_bytes(mm.NON_CANONICAL, 0, 4 | mm.ERR_INDEX_POINT)
    assert memory.read_bytes(0x30000, 192) == b"\xa5" * 192

    memory.write_bytes(0xC0, mm.descriptor_bytes(5, 0x10000, 0x20000, 0x30000, opcode=3))
    assert build.run_job(memory, 0xC0).status == mm.BAD_DESC
    assert memory.read_bytes(0xC4, 16) == mm.status_bytes(mm.BAD_DESC)
    assert memory.read_bytes(0x30000, 192) == b"\xa5" * 192


def test_odd_n_ignores_upper_half_of_last_scalar_beat():
    build = narrow()
    rng = random.Random(29)
    points, scalars = corner_job(build, rng, 3)
    memory = mm.Memory()
    build.place_job(memory, 0, 0x10000, points, 0x20000, scalars, 0x30000)
    memory.write_bytes(0x20000 + 3 * 32, b"\xff" * 32)
    assert build.run_job(memory, 0).status == mm.DONE


def test_memory_partial_writes():
    memory = mm.Memory()
    memory.write_bytes(0x3C, bytes(range(8)))
    assert memory.read_bytes(0x3C, 8) == bytes(range(8))
    assert [address for address, _ in memory.items()] == [0x00, 0x40]
    assert memory.items()[1][1] == 0x07060504
    assert mm.beat_hex(1) == "0" * 127 + "1"
