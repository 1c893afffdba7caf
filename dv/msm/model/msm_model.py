"""Transaction-level reference model of the Bandoneon MSM engine, written from its interface specification.

Field elements inside the model are canonical integers. Coordinates are held in Montgomery form
(x R mod q) exactly as in memory, and projective points are (X, Y, Z) triples with x = X/Z, y = Y/Z.
"""

BLS12_381 = {
    "q": 0x1A0111EA397FE69A4B1BA7B6434BACD764774B84F38512BF6730D2A0F6B0F6241EABFFFEB153FFFFB9FEFFFFFFFFAAAB,
    "b": 4,
    "width": 384,
    "r": 0x73EDA753299D7D483339D80809A1D80553BDA402FFFE5BFEFFFFFFFF00000001,
    "generator": (
        0x17F1D3A73197D7942695638C4FA9AC0FC3688C4F9774B905A14E3A3F171BAC586C55E83FF97A1AEFFB3AF00ADB22C6BB,
        0x08B3F481E3AAA0F1A09E30ED741D8AE4FCF5E095D5D00AF600DB18CB2C04B3EDD03CC744A2888AE40CAA232946C5E7E1,
    ),
}

# narrow curves, derived by test_curve.py
TEST_CURVE = {"q": 0x3FFFFFFFFFFFFFC7, "b": 2, "width": 64}
TEST_CURVE_61 = {"q": 0x1FFFFFFFFFFFFFFF, "b": 5, "width": 64}

DEFAULT_PARAMETERS = {
    "field_w": 384,
    "modulus": BLS12_381["q"],
    "curve_b": 4,
    "scalar_modulus": BLS12_381["r"],
    "window_bits": 10,
    "windows_per_pass": 4,
    "reduce_segments": 16,
}

ID_VALUE = 0x424E4D01

# status codes
DONE = 1
NON_CANONICAL = 3
AXI_ERROR = 4
ABORTED = 5
BAD_DESC = 6

RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3

OPCODE_MSM = 1
MAX_POINTS = 1 << 26

BEAT_BYTES = 64
POINT_BYTES = 128
SCALAR_BYTES = 32
RESULT_BYTES = 192
DESC_BYTES = 64
INFINITY_BIT = 384

ERR_INDEX_SCALAR = 1 << 30
ERR_INDEX_POINT = 1 << 31

# registers
REG_ID = 0x000
REG_CAPS = 0x004
REG_FIELD = 0x008
REG_SCALAR = 0x00C
REG_CTRL = 0x010
REG_STATUS = 0x014
REG_RING_BASE_LO = 0x020
REG_RING_BASE_HI = 0x024
REG_RING_SIZE = 0x028
REG_RING_HEAD = 0x02C
REG_RING_TAIL = 0x030
REG_IRQ_STATUS = 0x040
REG_IRQ_ENABLE = 0x044
REG_LAST_STATUS = 0x048
REG_LAST_INDEX = 0x04C
REG_QERR_INFO = 0x050
REG_QERR_ADDR_LO = 0x054
REG_QERR_ADDR_HI = 0x058
REG_PERF_CYCLES_LO = 0x060
REG_PERF_CYCLES_HI = 0x064
REG_PERF_ADDS_LO = 0x068
REG_PERF_ADDS_HI = 0x06C
REG_PERF_JOBS = 0x070
REG_PERF_CTRL = 0x074
REG_PERF_ACC_CYCLES_LO = 0x078
REG_PERF_ACC_CYCLES_HI = 0x07C
REG_PERF_STALL_AR_LO = 0x080
REG_PERF_STALL_AR_HI = 0x084
REG_PERF_STALL_R_LO = 0x088
REG_PERF_STALL_R_HI = 0x08C
REG_PERF_STALL_AW_LO = 0x090
REG_PERF_STALL_AW_HI = 0x094
REG_PERF_STALL_W_LO = 0x098
REG_PERF_STALL_W_HI = 0x09C
REG_PERF_STALL_B_LO = 0x0A0
REG_PERF_STALL_B_HI = 0x0A4
REG_PERF_ACC_ADDS_LO = 0x0A8
REG_PERF_ACC_ADDS_HI = 0x0AC
REG_JERR_INFO = 0x0B0
REG_JERR_ADDR_LO = 0x0B4
REG_JERR_ADDR_HI = 0x0B8
REG_PERF_RETRIES_LO = 0x0C0
REG_PERF_RETRIES_HI = 0x0C4

CTRL_ENABLE = 1
CTRL_ABORT = 2
STATUS_BUSY = 1
STATUS_QUEUE_ERROR = 2
IRQ_JOB_DONE = 1
IRQ_JOB_ERROR = 2
IRQ_QUEUE_ERROR = 4

SMALL_PRIMES = (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37, 41)


def is_probable_prime(n):
    """Miller-Rabin with the first 13 primes as bases, exact below 3.3e24."""
    if n < 2:
        return False
    for p in SMALL_PRIMES:
        if n % p == 0:
            return n == p
    d = n - 1
    shift = 0
    while d % 2 == 0:
        d //= 2
        shift += 1
    for base in SMALL_PRIMES:
        x = pow(base, d, n)
        if x in (1, n - 1):
            continue
        for _ in range(shift - 1):
            x = x * x % n
            if x == n - 1:
                break
        else:
            return False
    return True


def cubic_has_root(q, b):
    """True when x^3 + b has a root modulo the prime q."""
    if q % 3 != 1 or b % q == 0:
        return True
    return pow(-b % q, (q - 1) // 3, q) == 1


class Field:
    def __init__(self, q, width):
        if q < 3 or q % 2 == 0:
            raise ValueError("modulus must be an odd prime")
        if q >= 1 << (width - 2):
            raise ValueError("modulus must be below 2^(FIELD_W-2)")
        self.q = q
        self.width = width
        self.R = 1 << width
        self.one = self.R % q
        self.r_inv = pow(self.R, -1, q)
        self.r_squared = self.R * self.R % q
        self._nonresidue = None

    def to_mont(self, x):
        return x * self.R % self.q

    def from_mont(self, value):
        return value * self.r_inv % self.q

    def mont_mul(self, a, b):
        return a * b * self.r_inv % self.q

    def add(self, a, b):
        return (a + b) % self.q

    def sub(self, a, b):
        return (a - b) % self.q

    def neg(self, a):
        return -a % self.q

    def mont_inverse(self, a):
        if a % self.q == 0:
            raise ZeroDivisionError("zero has no inverse")
        return pow(a, -1, self.q) * self.r_squared % self.q

    def is_square(self, a):
        a %= self.q
        return a == 0 or pow(a, (self.q - 1) // 2, self.q) == 1

    def nonresidue(self):
        if self._nonresidue is None:
            candidate = 2
            while self.is_square(candidate):
                candidate += 1
            self._nonresidue = candidate
        return self._nonresidue

    def sqrt(self, a):
        """A square root of a in normal form, or None when a is not a square."""
        q = self.q
        a %= q
        if a == 0:
            return 0
        if not self.is_square(a):
            return None
        if q % 4 == 3:
            return pow(a, (q + 1) // 4, q)

        # tonelli-shanks
        odd = q - 1
        shift = 0
        while odd % 2 == 0:
            odd //= 2
            shift += 1
        c = pow(self.nonresidue(), odd, q)
        x = pow(a, (odd + 1) // 2, q)
        t = pow(a, odd, q)
        m = shift
        while t != 1:
            i = 1
            t2 = t * t % q
            while t2 != 1:
                t2 = t2 * t2 % q
                i += 1
            factor = pow(c, 1 << (m - i - 1), q)
            x = x * factor % q
            c = factor * factor % q
            t = t * c % q
            m = i
        return x


class Curve:
    """Short Weierstrass curve y^2 = x^3 + b over a Field, points in projective Montgomery form."""

    def __init__(self, field, b):
        self.field = field
        self.b = b
        self.b_mont = field.to_mont(b)
        self.b3_mont = field.to_mont(3 * b)

    def identity(self):
        return (0, self.field.one, 0)

    def from_affine(self, x, y, inf=0):
        if inf:
            return self.identity()
        return (x, y, self.field.one)

    def add(self, p1, p2):
        """Renes, Costello and Batina, Complete addition formulas, Algorithm 7 (a = 0)."""
        q = self.field.q
        r_inv = self.field.r_inv
        b3 = self.b3_mont
        x1, y1, z1 = p1
        x2, y2, z2 = p2

        t0 = x1 * x2 * r_inv % q
        t1 = y1 * y2 * r_inv % q
        t2 = z1 * z2 * r_inv % q
        t3 = (x1 + y1) % q
        t4 = (x2 + y2) % q
        t3 = t3 * t4 * r_inv % q
        t4 = (t0 + t1) % q
        t3 = (t3 - t4) % q
        t4 = (y1 + z1) % q
        x3 = (y2 + z2) % q
        t4 = t4 * x3 * r_inv % q
        x3 = (t1 + t2) % q
        t4 = (t4 - x3) % q
        x3 = (x1 + z1) % q
        y3 = (x2 + z2) % q
        x3 = x3 * y3 * r_inv % q
        y3 = (t0 + t2) % q
        y3 = (x3 - y3) % q
        x3 = (t0 + t0) % q
        t0 = (x3 + t0) % q
        t2 = b3 * t2 * r_inv % q
        z3 = (t1 + t2) % q
        t1 = (t1 - t2) % q
        y3 = b3 * y3 * r_inv % q
        x3 = t4 * y3 * r_inv % q
        t2 = t3 * t1 * r_inv % q
        x3 = (t2 - x3) % q
        y3 = y3 * t0 * r_inv % q
        t1 = t1 * z3 * r_inv % q
        y3 = (t1 + y3) % q
        t0 = t0 * t3 * r_inv % q
        z3 = z3 * t4 * r_inv % q
        z3 = (z3 + t0) % q
        return (x3, y3, z3)

    def double(self, p):
        return self.add(p, p)

    def neg(self, p):
        x, y, z = p
        return (x, -y % self.field.q, z)

    def is_identity(self, p):
        return p[2] % self.field.q == 0

    def eq(self, p1, p2):
        q = self.field.q
        x1, y1, z1 = p1
        x2, y2, z2 = p2
        if z1 % q == 0 or z2 % q == 0:
            return z1 % q == 0 and z2 % q == 0
        return (x1 * z2 - x2 * z1) % q == 0 and (y1 * z2 - y2 * z1) % q == 0

    def to_affine(self, p):
        """Memory-format triple (x, y, inf) in Montgomery form, (0, 0, 1) for the identity."""
        if self.is_identity(p):
            return (0, 0, 1)
        field = self.field
        z_inv = field.mont_inverse(p[2])
        return (field.mont_mul(p[0], z_inv), field.mont_mul(p[1], z_inv), 0)

    def on_curve(self, p):
        """Y^2 Z = X^3 + b Z^3, and not (0, 0, 0)."""
        field = self.field
        x, y, z = (value % field.q for value in p)
        if x == 0 and y == 0 and z == 0:
            return False
        mul = field.mont_mul
        left = mul(mul(y, y), z)
        z_cubed = mul(mul(z, z), z)
        right = (mul(mul(x, x), x) + mul(self.b_mont, z_cubed)) % field.q
        return left == right

    def affine_on_curve(self, x, y, inf=0):
        if inf:
            return x == 0 and y == 0
        return self.on_curve(self.from_affine(x, y))

    def random_point(self, rng):
        field = self.field
        q = field.q
        while True:
            x = rng.randrange(q)
            y = field.sqrt((x * x * x + self.b) % q)
            if y is None:
                continue
            if rng.getrandbits(1):
                y = -y % q
            return (field.to_mont(x), field.to_mont(y), 0)

    def scalar_mul(self, k, p):
        if k < 0:
            return self.scalar_mul(-k, self.neg(p))
        result = self.identity()
        for bit in bin(k)[2:]:
            result = self.add(result, result)
            if bit == "1":
                result = self.add(result, p)
        return result


def recode(s, c, windows):
    """Signed digits of s in windows of c bits, lowest window first."""
    if s < 0:
        raise ValueError("scalar must not be negative")
    mask = (1 << c) - 1
    half = 1 << (c - 1)
    digits = []
    carry = 0
    for window in range(windows):
        value = ((s >> (c * window)) & mask) + carry
        if value > half:
            digits.append(value - (1 << c))
            carry = 1
        else:
            digits.append(value)
            carry = 0
    if carry or s >> (c * windows):
        raise ValueError("scalar 0x%x does not fit %d windows of %d bits" % (s, windows, c))
    return digits


def compose(digits, c):
    return sum(digit << (c * window) for window, digit in enumerate(digits))


# memory formats


def point_bytes(x, y, inf=0):
    if not 0 <= x < 1 << INFINITY_BIT or not 0 <= y < 1 << INFINITY_BIT or inf not in (0, 1):
        raise ValueError("point does not fit the memory format")
    beat0 = x | inf << INFINITY_BIT
    return beat0.to_bytes(BEAT_BYTES, "little") + y.to_bytes(BEAT_BYTES, "little")


def point_beats(data):
    return int.from_bytes(data[:BEAT_BYTES], "little"), int.from_bytes(data[BEAT_BYTES:POINT_BYTES], "little")


def scalar_bytes(s):
    return s.to_bytes(SCALAR_BYTES, "little")


def result_bytes(p):
    return b"".join(value.to_bytes(BEAT_BYTES, "little") for value in p)


def result_beats(data):
    if len(data) != RESULT_BYTES:
        raise ValueError("a result is three beats")
    return tuple(int.from_bytes(data[BEAT_BYTES * i : BEAT_BYTES * (i + 1)], "little") for i in range(3))


def parse_result(data, field_w):
    """X, Y and Z from the three result beats, each taken from bits FIELD_W-1:0."""
    mask = (1 << field_w) - 1
    return tuple(beat & mask for beat in result_beats(data))


def ctrl_word(opcode=OPCODE_MSM, irq=0, reserved=0):
    return (opcode & 0xFF) | (irq & 1) << 8 | (reserved & 0x7FFFFF) << 9


def descriptor_bytes(n, points, scalars, result, irq=0, opcode=OPCODE_MSM, ctrl_reserved=0,
                     status=0, err_addr=0, err_index=0, reserved=b""):
    data = (
        ctrl_word(opcode, irq, ctrl_reserved).to_bytes(4, "little")
        + status.to_bytes(4, "little")
        + err_addr.to_bytes(8, "little")
        + err_index.to_bytes(4, "little")
        + n.to_bytes(4, "little")
        + points.to_bytes(8, "little")
        + scalars.to_bytes(8, "little")
        + result.to_bytes(8, "little")
    )
    return data + bytes(reserved).ljust(16, b"\0")[:16]


def parse_descriptor(data):
    if len(data) != DESC_BYTES:
        raise ValueError("a descriptor is 64 bytes")

    def field(start, size):
        return int.from_bytes(data[start : start + size], "little")

    ctrl = field(0, 4)
    return {
        "ctrl": ctrl,
        "opcode": ctrl & 0xFF,
        "irq": ctrl >> 8 & 1,
        "ctrl_reserved": ctrl >> 9,
        "status": field(4, 4),
        "err_addr": field(8, 8),
        "err_index": field(16, 4),
        "n": field(20, 4),
        "points": field(24, 8),
        "scalars": field(32, 8),
        "result": field(40, 8),
        "reserved": field(48, 16),
    }


def desc_bad(data):
    """Names of the descriptor rules that data breaks, empty for a good descriptor."""
    desc = parse_descriptor(data)
    broken = []
    if desc["opcode"] != OPCODE_MSM:
        broken.append("opcode")
    if desc["ctrl_reserved"]:
        broken.append("ctrl_reserved")
    if desc["reserved"]:
        broken.append("reserved")
    if not 1 <= desc["n"] <= MAX_POINTS:
        broken.append("n")
    if desc["points"] % 128:
        broken.append("points_align")
    if desc["scalars"] % 64:
        broken.append("scalars_align")
    if desc["result"] % 256:
        broken.append("result_align")
    return broken


def status_word(code, channel=0, resp=0):
    return code | (channel & 1) << 4 | (resp & 3) << 5


def unpack_status(word):
    return {"code": word & 0xF, "channel": word >> 4 & 1, "resp": word >> 5 & 3, "reserved": word >> 7}


def err_index_word(index, point_bad, scalar_bad):
    return index | int(bool(scalar_bad)) << 30 | int(bool(point_bad)) << 31


def status_bytes(status, err_addr=0, err_index=0):
    """Bytes 4 to 19 of a descriptor after its status write."""
    return status.to_bytes(4, "little") + err_addr.to_bytes(8, "little") + err_index.to_bytes(4, "little")


def beat_hex(value):
    return "%0128x" % value


class Memory:
    """Sparse memory of 64-byte beats, zero where never written."""

    def __init__(self):
        self.beats = {}

    def read_bytes(self, addr, length):
        out = bytearray()
        while length:
            base = addr & ~(BEAT_BYTES - 1)
            offset = addr - base
            take = min(length, BEAT_BYTES - offset)
            out += self.beats.get(base, 0).to_bytes(BEAT_BYTES, "little")[offset : offset + take]
            addr += take
            length -= take
        return bytes(out)

    def write_bytes(self, addr, data):
        position = 0
        while position < len(data):
            base = (addr + position) & ~(BEAT_BYTES - 1)
            offset = addr + position - base
            take = min(len(data) - position, BEAT_BYTES - offset)
            beat = bytearray(self.beats.get(base, 0).to_bytes(BEAT_BYTES, "little"))
            beat[offset : offset + take] = data[position : position + take]
            self.beats[base] = int.from_bytes(beat, "little")
            position += take

    def items(self):
        return sorted(self.beats.items())


class JobOutcome:
    def __init__(self, status, err_index=0, result=None, acc_adds=0):
        self.status = status
        self.err_index = err_index
        self.result = result
        self.acc_adds = acc_adds

    @property
    def code(self):
        return self.status & 0xF

    def __repr__(self):
        return "JobOutcome(status=0x%x, err_index=0x%x, result=%r, acc_adds=%d)" % (
            self.status, self.err_index, self.result, self.acc_adds)


class Build:
    def __init__(self, field_w, modulus, curve_b, scalar_modulus, window_bits, windows_per_pass,
                 reduce_segments):
        if field_w % 8 or not 64 <= field_w <= 384:
            raise ValueError("FIELD_W must be 64 to 384 and a multiple of 8")
        if not is_probable_prime(modulus) or modulus == 2 or modulus >= 1 << (field_w - 2):
            raise ValueError("MODULUS must be an odd prime below 2^(FIELD_W-2)")
        if not 1 <= curve_b <= 16:
            raise ValueError("CURVE_B must be 1 to 16")
        if cubic_has_root(modulus, curve_b):
            raise ValueError("x^3 + CURVE_B must have no root modulo MODULUS")
        if scalar_modulus % 2 == 0 or not 3 <= scalar_modulus < 1 << 256:
            raise ValueError("SCALAR_MODULUS must be odd, 3 to 2^256 - 1")
        if not 4 <= window_bits <= 12:
            raise ValueError("WINDOW_BITS must be 4 to 12")
        if not 1 <= windows_per_pass <= 4:
            raise ValueError("WINDOWS_PER_PASS must be 1 to 4")
        if reduce_segments & (reduce_segments - 1) or not 1 <= reduce_segments <= 32:
            raise ValueError("REDUCE_SEGMENTS must be a power of 2, 1 to 32")
        if reduce_segments > 1 << (window_bits - 1):
            raise ValueError("REDUCE_SEGMENTS must be at most 2^(WINDOW_BITS-1)")

        self.field_w = field_w
        self.modulus = modulus
        self.curve_b = curve_b
        self.scalar_modulus = scalar_modulus
        self.c = window_bits
        self.K = windows_per_pass
        self.S = reduce_segments
        self.field = Field(modulus, field_w)
        self.curve = Curve(self.field, curve_b)

        self.B = scalar_modulus.bit_length()
        self.W = -(-(self.B + 1) // self.c)
        self.M = 1 << (self.c - 1)
        self.passes = -(-self.W // self.K)

    @classmethod
    def default(cls, **overrides):
        return cls(**dict(DEFAULT_PARAMETERS, **overrides))

    @classmethod
    def narrow(cls, scalar_modulus, window_bits=4, windows_per_pass=4, reduce_segments=1, curve=None):
        curve = curve or TEST_CURVE
        return cls(curve["width"], curve["q"], curve["b"], scalar_modulus, window_bits, windows_per_pass,
                   reduce_segments)

    def __repr__(self):
        return "Build(FIELD_W=%d, MODULUS=0x%x, CURVE_B=%d, SCALAR_MODULUS=0x%x, c=%d, K=%d, S=%d)" % (
            self.field_w, self.modulus, self.curve_b, self.scalar_modulus, self.c, self.K, self.S)

    # registers

    def caps(self):
        return self.c | self.K << 8 | self.S << 16 | self.W << 24

    def field_register(self):
        return self.field_w | self.curve_b << 16

    def scalar_register(self):
        return self.B

    # recoding

    def recode(self, s):
        return recode(s, self.c, self.W)

    def pass_windows(self, pass_index):
        return range(pass_index * self.K, min(pass_index * self.K + self.K, self.W))

    # pippenger

    def bucket_sums(self, points, scalars, window):
        return self._bucket_sums(points, [self.recode(s) for s in scalars], window)

    def _bucket_sums(self, points, digits, window):
        curve = self.curve
        buckets = [curve.identity()] * self.M
        for (x, y, inf), item_digits in zip(points, digits):
            digit = item_digits[window]
            if digit == 0 or inf:
                continue
            point = curve.from_affine(x, y)
            if digit < 0:
                point = curve.neg(point)
            buckets[abs(digit) - 1] = curve.add(buckets[abs(digit) - 1], point)
        return buckets

    def window_result(self, buckets):
        """B_1 + 2 B_2 + ... + M B_M by running sums over REDUCE_SEGMENTS segments."""
        curve = self.curve
        length = len(buckets) // self.S
        inner_total = curve.identity()
        segment_sums = []
        for segment in range(self.S):
            running = curve.identity()
            total = curve.identity()
            for bucket in reversed(buckets[segment * length : (segment + 1) * length]):
                running = curve.add(running, bucket)
                total = curve.add(total, running)
            segment_sums.append(running)
            inner_total = curve.add(inner_total, total)

        # segment s starts at bucket s * length + 1, so its running sum is owed s * length more times
        running = curve.identity()
        offsets = curve.identity()
        for segment in range(self.S - 1, 0, -1):
            running = curve.add(running, segment_sums[segment])
            offsets = curve.add(offsets, running)
        for _ in range(length.bit_length() - 1):
            offsets = curve.add(offsets, offsets)
        return curve.add(inner_total, offsets)

    def combine(self, window_results):
        curve = self.curve
        result = curve.identity()
        for window_sum in reversed(window_results):
            for _ in range(self.c):
                result = curve.add(result, result)
            result = curve.add(result, window_sum)
        return result

    def msm(self, points, scalars):
        if len(points) != len(scalars):
            raise ValueError("as many scalars as points")
        digits = [self.recode(s) for s in scalars]
        window_results = [None] * self.W
        for pass_index in range(self.passes):
            for window in self.pass_windows(pass_index):
                window_results[window] = self.window_result(self._bucket_sums(points, digits, window))
        return self.combine(window_results)

    def direct(self, points, scalars):
        curve = self.curve
        total = curve.identity()
        for (x, y, inf), s in zip(points, scalars):
            total = curve.add(total, curve.scalar_mul(s, curve.from_affine(x, y, inf)))
        return total

    def acc_adds(self, points, scalars):
        """Bucket accumulations of a job that ends with DONE (PERF_ACC_ADDS)."""
        count = 0
        for (x, y, inf), s in zip(points, scalars):
            if not inf:
                count += sum(1 for digit in self.recode(s) if digit)
        return count

    # checks

    def point_bad(self, point):
        if isinstance(point, (bytes, bytearray)):
            beat0, beat1 = point_beats(point)
            mask = (1 << self.field_w) - 1
            x = beat0 & mask
            y = beat1 & mask
            inf = beat0 >> INFINITY_BIT & 1
            if beat0 & ~(mask | 1 << INFINITY_BIT) or beat1 & ~mask:
                return True
        else:
            x, y, inf = point
            if inf not in (0, 1):
                return True
        return x >= self.modulus or y >= self.modulus or bool(inf and (x or y))

    def scalar_bad(self, scalar):
        if isinstance(scalar, (bytes, bytearray)):
            scalar = int.from_bytes(scalar, "little")
        return scalar >= self.scalar_modulus

    def non_canonical(self, point, scalar):
        """(point offends, scalar offends) for a point as 128 bytes or (x, y, inf), a scalar as int or bytes."""
        return self.point_bad(point), self.scalar_bad(scalar)

    def job_status(self, descriptor, points, scalars):
        """Status word and ERR_INDEX of a job whose data reads all return OKAY and that is not aborted."""
        if desc_bad(descriptor):
            return status_word(BAD_DESC), 0
        n = parse_descriptor(descriptor)["n"]
        if len(points) < n or len(scalars) < n:
            raise ValueError("fewer items than the descriptor's N")
        for index in range(n):
            point_offends, scalar_offends = self.non_canonical(points[index], scalars[index])
            if point_offends or scalar_offends:
                return status_word(NON_CANONICAL), err_index_word(index, point_offends, scalar_offends)
        return status_word(DONE), 0

    def result_problems(self, data, expected=None):
        """What is wrong with a 192-byte result, compared projectively with expected when given."""
        problems = []
        mask = (1 << self.field_w) - 1
        beats = result_beats(data)
        for name, beat in zip("XYZ", beats):
            if beat & ~mask:
                problems.append("%s has bits set above FIELD_W" % name)
            if beat & mask >= self.modulus:
                problems.append("%s is not below q" % name)
        point = tuple(beat & mask for beat in beats)
        if point[2] == 0 and point[0] != 0:
            problems.append("identity with X nonzero")
        if point == (0, 0, 0):
            problems.append("(0, 0, 0) is no point")
        if expected is not None and not self.curve.eq(point, expected):
            problems.append("result differs from the expected sum")
        return problems

    # jobs in memory

    def place_job(self, memory, descriptor_address, points_address, points, scalars_address, scalars,
                  result_address, irq=0):
        """Write a job's points, scalars and descriptor, points and scalars as items or raw bytes."""
        if len(points) != len(scalars):
            raise ValueError("as many scalars as points")
        point_data = [p if isinstance(p, (bytes, bytearray)) else point_bytes(*p) for p in points]
        scalar_data = [s if isinstance(s, (bytes, bytearray)) else scalar_bytes(s) for s in scalars]
        memory.write_bytes(points_address, b"".join(point_data))
        memory.write_bytes(scalars_address, b"".join(scalar_data))
        descriptor = descriptor_bytes(len(points), points_address, scalars_address, result_address, irq)
        memory.write_bytes(descriptor_address, descriptor)
        return descriptor

    def read_job(self, memory, descriptor):
        desc = parse_descriptor(descriptor)
        n = desc["n"]
        point_data = memory.read_bytes(desc["points"], POINT_BYTES * n)
        scalar_data = memory.read_bytes(desc["scalars"], SCALAR_BYTES * n)
        points = [point_data[POINT_BYTES * i : POINT_BYTES * (i + 1)] for i in range(n)]
        scalars = [scalar_data[SCALAR_BYTES * i : SCALAR_BYTES * (i + 1)] for i in range(n)]
        return points, scalars

    def evaluate_job(self, memory, descriptor_address):
        """Outcome of the job of one descriptor in memory, for a job without bus errors or abort."""
        descriptor = memory.read_bytes(descriptor_address, DESC_BYTES)
        if desc_bad(descriptor):
            return JobOutcome(status_word(BAD_DESC))
        raw_points, raw_scalars = self.read_job(memory, descriptor)
        status, err_index = self.job_status(descriptor, raw_points, raw_scalars)
        outcome = JobOutcome(status, err_index)
        if status == status_word(DONE):
            mask = (1 << self.field_w) - 1
            points = []
            for data in raw_points:
                beat0, beat1 = point_beats(data)
                points.append((beat0 & mask, beat1 & mask, beat0 >> INFINITY_BIT & 1))
            scalars = [int.from_bytes(data, "little") for data in raw_scalars]
            outcome.result = self.msm(points, scalars)
            outcome.acc_adds = self.acc_adds(points, scalars)
        return outcome

    def write_result(self, memory, descriptor_address, outcome):
        if outcome.result is not None:
            result_address = parse_descriptor(memory.read_bytes(descriptor_address, DESC_BYTES))["result"]
            memory.write_bytes(result_address, result_bytes(outcome.result))

    def run_job(self, memory, descriptor_address):
        """Evaluate a job and write its result and status into memory.

        The result is the model's own representative, which a testbench compares projectively.
        """
        outcome = self.evaluate_job(memory, descriptor_address)
        self.write_result(memory, descriptor_address, outcome)
        memory.write_bytes(descriptor_address + 4, status_bytes(outcome.status, 0, outcome.err_index))
        return outcome

# counters that depend on timing, known only while they hold their cleared value
TIMING_COUNTERS = (
    "PERF_CYCLES", "PERF_ADDS", "PERF_ACC_CYCLES", "PERF_STALL_AR", "PERF_STALL_R", "PERF_STALL_AW",
    "PERF_STALL_W", "PERF_STALL_B", "PERF_RETRIES",
)

RING_INDEX_MASK = 0xFFFF
RING_BASE_LO_MASK = 0xFFFFFFC0
IRQ_MASK = 0x7


class Block:
    """Registers, descriptor ring and jobs of one engine, in job order without cycle timing.

    Every access is taken to fall while no job is in flight, so the fetch index is always
    RING_TAIL. A register whose value depends on
    timing reads as None. Bus errors and aborts are applied by the testbench through finish_job and
    queue_error, because where they land depends on timing.
    """

    def __init__(self, build, memory=None):
        self.build = build
        self.memory = memory if memory is not None else Memory()
        self.reset()

    def reset(self):
        self.enable = 0
        self.queue_error_flag = 0
        self.ring_base = 0
        self.ring_size = 0
        self.ring_head = 0
        self.ring_tail = 0
        self.irq_status = 0
        self.irq_enable = 0
        self.last_status = 0
        self.last_index = 0
        self.qerr_info = 0
        self.qerr_addr = 0
        self.jerr_info = 0
        self.jerr_addr = 0
        self.perf_jobs = 0
        self.perf_acc_adds = 0
        self.acc_adds_known = True
        self.timing_known = True
        self.kept = None

    def irq(self):
        return bool(self.irq_status & self.irq_enable)

    def descriptor_address(self, index):
        return self.ring_base + DESC_BYTES * index

    # apb

    def read(self, offset):
        """(value, slverr), with None as the value of a register that depends on timing."""
        offset &= 0xFFC
        build = self.build
        values = {
            REG_ID: ID_VALUE,
            REG_CAPS: build.caps(),
            REG_FIELD: build.field_register(),
            REG_SCALAR: build.scalar_register(),
            REG_CTRL: self.enable,
            REG_STATUS: self.queue_error_flag << 1 | (self.kept is not None),
            REG_RING_BASE_LO: self.ring_base & RING_BASE_LO_MASK,
            REG_RING_BASE_HI: self.ring_base >> 32,
            REG_RING_SIZE: self.ring_size,
            REG_RING_HEAD: self.ring_head,
            REG_RING_TAIL: self.ring_tail,
            REG_IRQ_STATUS: self.irq_status,
            REG_IRQ_ENABLE: self.irq_enable,
            REG_LAST_STATUS: self.last_status,
            REG_LAST_INDEX: self.last_index,
            REG_QERR_INFO: self.qerr_info,
            REG_QERR_ADDR_LO: self.qerr_addr & 0xFFFFFFFF,
            REG_QERR_ADDR_HI: self.qerr_addr >> 32,
            REG_PERF_JOBS: self.perf_jobs,
            REG_PERF_CTRL: 0,
            REG_PERF_ACC_ADDS_LO: self.perf_acc_adds & 0xFFFFFFFF if self.acc_adds_known else None,
            REG_PERF_ACC_ADDS_HI: self.perf_acc_adds >> 32 & 0xFFFFFFFF if self.acc_adds_known else None,
            REG_JERR_INFO: self.jerr_info,
            REG_JERR_ADDR_LO: self.jerr_addr & 0xFFFFFFFF,
            REG_JERR_ADDR_HI: self.jerr_addr >> 32,
        }
        for name in TIMING_COUNTERS:
            for half in ("_LO", "_HI"):
                values[globals()["REG_" + name + half]] = 0 if self.timing_known else None
        if offset not in values:
            return 0, True
        return values[offset], False

    def write(self, offset, value):
        """Apply an APB write and return its slverr."""
        offset &= 0xFFC
        value &= 0xFFFFFFFF
        if self.read(offset)[1]:
            return True
        idle = not self.enable and self.kept is None
        if offset == REG_CTRL:
            if value & CTRL_ENABLE:
                self.queue_error_flag = 0
            self.enable = 0 if value & CTRL_ABORT else value & CTRL_ENABLE
        elif offset == REG_RING_BASE_LO and idle:
            self.ring_base = self.ring_base & ~0xFFFFFFFF | value & RING_BASE_LO_MASK
        elif offset == REG_RING_BASE_HI and idle:
            self.ring_base = self.ring_base & 0xFFFFFFFF | value << 32
        elif offset == REG_RING_SIZE and idle:
            self.ring_size = value & RING_INDEX_MASK
            self.ring_head = 0
            self.ring_tail = 0
        elif offset == REG_RING_HEAD:
            if value & RING_INDEX_MASK < self.ring_size:
                self.ring_head = value & RING_INDEX_MASK
        elif offset == REG_IRQ_STATUS:
            self.irq_status &= ~value & IRQ_MASK
        elif offset == REG_IRQ_ENABLE:
            self.irq_enable = value & IRQ_MASK
        elif offset == REG_PERF_CTRL and value & 1:
            self.perf_jobs = 0
            self.perf_acc_adds = 0
            self.acc_adds_known = True
            self.timing_known = True
        return False

    # jobs

    def pending(self):
        return bool(self.enable) and self.ring_tail != self.ring_head

    def next_job(self):
        """Ring index and descriptor address of the job the block fetches next, or None."""
        if not self.pending():
            return None
        return self.ring_tail, self.descriptor_address(self.ring_tail)

    def run_next(self):
        index, address = self.next_job()
        if self.kept is not None:
            # a kept status word is written again, and the job is not evaluated again
            index, outcome, err_addr = self.kept
            self.kept = None
            self.finish_job(index, outcome, err_addr)
            return index, outcome
        outcome = self.build.evaluate_job(self.memory, address)
        self.finish_job(index, outcome)
        return index, outcome

    def run(self):
        """Run every queued job that has no bus error and is not aborted, in ring order."""
        finished = []
        for _ in range(self.ring_size):
            if not self.pending():
                break
            finished.append(self.run_next())
        return finished

    def finish_job(self, index, outcome, err_addr=0):
        """Record a job whose status write returned OKAY, with an outcome that may come from the testbench."""
        address = self.descriptor_address(index)
        descriptor = parse_descriptor(self.memory.read_bytes(address, DESC_BYTES))
        self.build.write_result(self.memory, address, outcome)
        self.memory.write_bytes(address + 4, status_bytes(outcome.status, err_addr, outcome.err_index))
        code = outcome.status & 0xF
        if code == AXI_ERROR:
            fields = unpack_status(outcome.status)
            self.jerr_info = fields["channel"] | fields["resp"] << 1 | index << 16
            self.jerr_addr = err_addr
        if code == DONE:
            self.perf_acc_adds = (self.perf_acc_adds + outcome.acc_adds) & ((1 << 64) - 1)
            if descriptor["irq"]:
                self.irq_status |= IRQ_JOB_DONE
        else:
            self.acc_adds_known = False
            self.irq_status |= IRQ_JOB_ERROR
        self.timing_known = False
        self.last_status = outcome.status
        self.last_index = index
        self.perf_jobs = (self.perf_jobs + 1) & 0xFFFFFFFF
        self.ring_tail = (index + 1) % self.ring_size

    def queue_error(self, channel, resp, index, outcome=None, err_addr=0):
        """A descriptor fetch (channel 0) or status write (channel 1) of ring entry index failed.

        For a failed status write, outcome is the job's, whose result was written before its status.
        The job stays in flight with its outcome kept until the block is enabled again.
        """
        if outcome is not None:
            self.build.write_result(self.memory, self.descriptor_address(index), outcome)
            self.kept = (index, outcome, err_addr)
        self.enable = 0
        self.queue_error_flag = 1
        self.irq_status |= IRQ_QUEUE_ERROR
        self.qerr_info = channel | resp << 1 | index << 16
        self.qerr_addr = self.descriptor_address(index)
        self.timing_known = False
