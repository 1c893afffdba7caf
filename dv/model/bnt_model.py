"""Transaction-level reference model of the Bandoneon-NTT block, written from the interface specification."""

from dataclasses import dataclass, field

BLS12_381_R = 0x73EDA753299D7D483339D80809A1D80553BDA402FFFE5BFEFFFFFFFF00000001

# field width: modulus of the build
MODULI = {
    16: 0x3001,
    32: 0x7F000001,
    64: 0x7FFFFFF900000001,
    256: BLS12_381_R,
}

SLOT_BYTES = 32
BEAT_BYTES = 64
DESC_BYTES = 128
SLOT_MASK = (1 << 256) - 1
ID_VALUE = 0x424E5401

OP_FORWARD = 0
OP_INVERSE = 1
OP_POINTWISE = 2
OP_RESERVED = 3

DONE = 1
BAD_ROOT = 2
NON_CANONICAL = 3
AXI_ERROR = 4
ABORTED = 5
BAD_DESC = 6

RESP_SLVERR = 2
RESP_DECERR = 3

REG_ID = 0x000
REG_CAPS = 0x004
REG_FIELD = 0x008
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
REG_PERF_LANE_OPS_LO = 0x068
REG_PERF_LANE_OPS_HI = 0x06C
REG_PERF_JOBS = 0x070
REG_PERF_CTRL = 0x074
REG_PERF_SCALE_OPS_LO = 0x078
REG_PERF_SCALE_OPS_HI = 0x07C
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

IRQ_JOB_DONE = 1
IRQ_JOB_ERROR = 2
IRQ_QUEUE_ERROR = 4


def two_adicity(value):
    count = 0
    while value % 2 == 0:
        value //= 2
        count += 1
    return count


def bit_reverse(index, bits):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (index & 1)
        index >>= 1
    return result


def bit_reverse_table(bits):
    table = [0] * (1 << bits)
    for index in range(1, 1 << bits):
        table[index] = table[index >> 1] >> 1 | (index & 1) << (bits - 1)
    return table


class Field:
    def __init__(self, width, modulus):
        if width % 8 or not 16 <= width <= 256:
            raise ValueError("field width must be 16 to 256 and a multiple of 8")
        if modulus % 2 == 0 or modulus >= 1 << (width - 1):
            raise ValueError("modulus must be odd and below 2^(FIELD_W-1)")
        self.width = width
        self.p = modulus
        self.radix = 1 << width
        self.r_mod = self.radix % modulus
        self.r_inv = pow(self.radix, -1, modulus)
        self.adicity = two_adicity(modulus - 1)
        self._nonresidue = None

    def to_mont(self, value):
        return value * self.radix % self.p

    def from_mont(self, value):
        return value * self.r_inv % self.p

    def mont_mul(self, a, b):
        return a * b * self.r_inv % self.p

    def mont_minus_one(self):
        return self.p - self.r_mod

    def nonresidue(self):
        if self._nonresidue is None:
            candidate = 2
            while pow(candidate, (self.p - 1) // 2, self.p) != self.p - 1:
                candidate += 1
            self._nonresidue = candidate
        return self._nonresidue

    def root_of_unity(self, n):
        """Primitive n-th root of unity in plain form, n a power of two."""
        if n < 1 or n & (n - 1) or two_adicity(n) > self.adicity:
            raise ValueError("no root of unity of order %d" % n)
        return pow(self.nonresidue(), (self.p - 1) // n, self.p)

    def inverse(self, value):
        return pow(value, -1, self.p)

    def is_canonical(self, slot):
        return 0 <= slot < self.p


def default_max_log_n(log_onchip, adicity):
    return min(24, adicity, 3 * log_onchip - 6)


def passes(log_n, log_onchip):
    """Passes through memory of a transform: 1 when resident, else 2 or 3."""
    if log_n <= log_onchip:
        return 1
    return 2 if log_n <= 2 * log_onchip - 3 else 3


def ntt_direct(values, w, p):
    n = len(values)
    return [sum(values[i] * pow(w, i * k, p) for i in range(n)) % p for k in range(n)]


def ntt_fast(values, w, p):
    """Iterative radix-2 decimation-in-time transform, natural order in and out."""
    n = len(values)
    bits = n.bit_length() - 1
    data = [values[r] % p for r in bit_reverse_table(bits)]
    length = 2
    while length <= n:
        half = length // 2
        step = pow(w, n // length, p)
        twiddles = [1] * half
        for j in range(1, half):
            twiddles[j] = twiddles[j - 1] * step % p
        # whole slices at a time, by block or by twiddle, whichever gives the longer slices
        if half >= n // length:
            for start in range(0, n, length):
                upper = data[start : start + half]
                lower = [a * t % p for a, t in zip(data[start + half : start + length], twiddles)]
                data[start : start + half] = [(u + v) % p for u, v in zip(upper, lower)]
                data[start + half : start + length] = [(u - v) % p for u, v in zip(upper, lower)]
        else:
            for j, t in enumerate(twiddles):
                upper = data[j::length]
                lower = [a * t % p for a in data[j + half :: length]]
                data[j::length] = [(u + v) % p for u, v in zip(upper, lower)]
                data[j + half :: length] = [(u - v) % p for u, v in zip(upper, lower)]
        length *= 2
    return data


def ntt(values, w, p):
    if len(values) <= 16:
        return ntt_direct(values, w, p)
    return ntt_fast(values, w, p)


def powers(g, n, p):
    out = [1] * n
    for i in range(1, n):
        out[i] = out[i - 1] * g % p
    return out


def forward(fld, x, w, g=1, layout=0):
    p = fld.p
    n = len(x)
    shifted = [a * b % p for a, b in zip(x, powers(g, n, p))]
    spectrum = ntt(shifted, w, p)
    if layout == 0:
        return spectrum
    bits = n.bit_length() - 1
    out = [0] * n
    for k, r in enumerate(bit_reverse_table(bits)):
        out[r] = spectrum[k]
    return out


def inverse(fld, data, w, g=1, layout=0):
    p = fld.p
    n = len(data)
    if layout == 0:
        spectrum = list(data)
    else:
        bits = n.bit_length() - 1
        spectrum = [data[r] for r in bit_reverse_table(bits)]
    summed = ntt(spectrum, w, p)
    n_inv = pow(n, -1, p)
    return [n_inv * a * b % p for a, b in zip(powers(g, n, p), summed)]


def pointwise(fld, x, y):
    return [fld.mont_mul(a, b) for a, b in zip(x, y)]


def root_ok(fld, root, log_n):
    """The block's root check on the descriptor's ROOT field."""
    if root >= fld.p:
        return False
    w = fld.from_mont(root)
    half = 1 << (log_n - 1)
    return fld.to_mont(pow(w, half, fld.p)) == fld.mont_minus_one()


def pack_ctrl(opcode, log_n, coset=0, layout=0, irq=0, reserved=0):
    return (opcode & 3) | (coset & 1) << 2 | (layout & 1) << 3 | (log_n & 0x1F) << 4 | (irq & 1) << 9 | reserved


def pack_status(code, channel=0, resp=0, index=0):
    return code | channel << 4 | resp << 5 | index << 8


def unpack_status(word):
    return {
        "code": word & 0xF,
        "channel": word >> 4 & 1,
        "resp": word >> 5 & 3,
        "reserved": word >> 7 & 1,
        "index": word >> 8,
    }


@dataclass
class Descriptor:
    opcode: int = OP_FORWARD
    log_n: int = 1
    coset: int = 0
    layout: int = 0
    irq: int = 0
    ctrl_reserved: int = 0
    status: int = 0
    err_addr: int = 0
    src: int = 0
    dst: int = 0
    src2: int = 0
    reserved: bytes = bytes(24)
    root: int = 0
    coset_gen: int = 0

    @property
    def ctrl(self):
        return pack_ctrl(self.opcode, self.log_n, self.coset, self.layout, self.irq, self.ctrl_reserved)

    @property
    def n(self):
        return 1 << self.log_n

    def pack(self):
        data = bytearray(DESC_BYTES)
        data[0:4] = self.ctrl.to_bytes(4, "little")
        data[4:8] = self.status.to_bytes(4, "little")
        data[8:16] = self.err_addr.to_bytes(8, "little")
        data[16:24] = self.src.to_bytes(8, "little")
        data[24:32] = self.dst.to_bytes(8, "little")
        data[32:40] = self.src2.to_bytes(8, "little")
        data[40:64] = self.reserved
        data[64:96] = self.root.to_bytes(32, "little")
        data[96:128] = self.coset_gen.to_bytes(32, "little")
        return bytes(data)

    @classmethod
    def unpack(cls, data):
        ctrl = int.from_bytes(data[0:4], "little")
        known = 0x3FF
        return cls(
            opcode=ctrl & 3,
            coset=ctrl >> 2 & 1,
            layout=ctrl >> 3 & 1,
            log_n=ctrl >> 4 & 0x1F,
            irq=ctrl >> 9 & 1,
            ctrl_reserved=ctrl & ~known & 0xFFFFFFFF,
            status=int.from_bytes(data[4:8], "little"),
            err_addr=int.from_bytes(data[8:16], "little"),
            src=int.from_bytes(data[16:24], "little"),
            dst=int.from_bytes(data[24:32], "little"),
            src2=int.from_bytes(data[32:40], "little"),
            reserved=bytes(data[40:64]),
            root=int.from_bytes(data[64:96], "little"),
            coset_gen=int.from_bytes(data[96:128], "little"),
        )


class Memory:
    """Sparse memory of 64-byte beats with a set of beats whose value is undefined."""

    def __init__(self):
        self.beats = {}
        self.undefined = set()

    def read_bytes(self, addr, length):
        out = bytearray()
        while length:
            base = addr & ~(BEAT_BYTES - 1)
            offset = addr - base
            take = min(length, BEAT_BYTES - offset)
            beat = self.beats.get(base, 0).to_bytes(BEAT_BYTES, "little")
            out += beat[offset : offset + take]
            addr += take
            length -= take
        return bytes(out)

    def write_bytes(self, addr, data):
        pos = 0
        while pos < len(data):
            base = (addr + pos) & ~(BEAT_BYTES - 1)
            offset = addr + pos - base
            take = min(len(data) - pos, BEAT_BYTES - offset)
            if take == BEAT_BYTES:
                self.beats[base] = int.from_bytes(data[pos : pos + take], "little")
            else:
                beat = bytearray(self.beats.get(base, 0).to_bytes(BEAT_BYTES, "little"))
                beat[offset : offset + take] = data[pos : pos + take]
                self.beats[base] = int.from_bytes(beat, "little")
            self.undefined.discard(base)
            pos += take

    def read_vector(self, addr, n):
        raw = self.read_bytes(addr, SLOT_BYTES * n)
        return [int.from_bytes(raw[SLOT_BYTES * i : SLOT_BYTES * (i + 1)], "little") for i in range(n)]

    def write_vector(self, addr, values):
        self.write_bytes(addr, b"".join(v.to_bytes(SLOT_BYTES, "little") for v in values))

    def mark_undefined(self, addr, length):
        for base in beats_of(addr, length):
            self.undefined.add(base)

    def is_defined(self, addr, length):
        return not any(base in self.undefined for base in beats_of(addr, length))


def beats_of(addr, length):
    first = addr & ~(BEAT_BYTES - 1)
    return range(first, addr + length, BEAT_BYTES)


def overlaps(lo_a, len_a, lo_b, len_b):
    return lo_a < lo_b + len_b and lo_b < lo_a + len_a


@dataclass
class ErrRule:
    lo: int
    hi: int
    kind: str
    resp: int
    skip: int = 0
    delay: int = 0

    def hits(self, addr, length):
        return overlaps(self.lo, self.hi - self.lo + 1, addr, length)


@dataclass
class Outcome:
    status: int
    err_addr: int = 0
    writes_dst: bool = False
    dst_undefined: bool = False
    result: list = field(default_factory=list)
    # failing bursts that can end the job, as (rule, status): the status names the one whose
    # error response arrives first, which the memory's timing decides
    candidates: list = field(default_factory=list)


class ModelError(Exception):
    """A case that the specification leaves undefined or timing dependent."""


class Block:
    def __init__(self, lanes, log_onchip, field_w, modulus, max_log_n=None):
        self.fld = Field(field_w, modulus)
        self.lanes = lanes
        self.log_onchip = log_onchip
        if max_log_n is None:
            max_log_n = default_max_log_n(log_onchip, self.fld.adicity)
        self.max_log_n = max_log_n
        self.mem = Memory()
        self.rules = []
        self.choices = {}
        self.status_unknown = set()
        self.err_addr_unknown = set()
        self.reset()

    # registers

    def reset(self):
        self.enable = 0
        self.queue_error = 0
        self.ring_base = 0
        self.ring_size = 0
        self.head = 0
        self.tail = 0
        self.irq_status = 0
        self.irq_enable = 0
        self.last_status = 0
        self.last_index = 0
        self.qerr_info = 0
        self.qerr_addr = 0
        self.perf_jobs = 0
        self.status_writes = 0
        self.kept = []
        self.fetch_limit = None
        self.last_status_mask = 0xFFFFFFFF
        self.irq_status_known = True
        self.job_log = []

    @property
    def caps(self):
        return self.lanes | self.log_onchip << 8 | self.max_log_n << 16

    @property
    def fetch_index(self):
        if self.ring_size == 0:
            return 0
        return (self.tail + len(self.kept)) % self.ring_size

    def irq_level(self):
        return int(bool(self.irq_status & self.irq_enable))

    def register(self, offset):
        """Expected read value of a register while no job is running. Jobs whose status words
        are kept after a failed status write count as in flight."""
        busy = int(bool(self.kept))
        values = {
            REG_ID: ID_VALUE,
            REG_CAPS: self.caps,
            REG_FIELD: self.fld.width,
            REG_CTRL: self.enable,
            REG_STATUS: busy | self.queue_error << 1 | len(self.kept) << 4,
            REG_RING_BASE_LO: self.ring_base & 0xFFFFFF80,
            REG_RING_BASE_HI: self.ring_base >> 32,
            REG_RING_SIZE: self.ring_size,
            REG_RING_HEAD: self.head,
            REG_RING_TAIL: self.tail,
            REG_IRQ_STATUS: self.irq_status,
            REG_IRQ_ENABLE: self.irq_enable,
            REG_LAST_STATUS: self.last_status,
            REG_LAST_INDEX: self.last_index,
            REG_QERR_INFO: self.qerr_info,
            REG_QERR_ADDR_LO: self.qerr_addr & 0xFFFFFFFF,
            REG_QERR_ADDR_HI: self.qerr_addr >> 32,
            REG_PERF_JOBS: self.perf_jobs & 0xFFFFFFFF,
            REG_PERF_CTRL: 0,
        }
        return values.get(offset, 0)

    def apb_write(self, offset, value, busy=False):
        value &= 0xFFFFFFFF
        idle = not self.enable and not busy and not self.kept
        if offset == REG_CTRL:
            self.fetch_limit = None
            if value & 1:
                self.queue_error = 0
            if value & 2:
                if self.kept:
                    raise ModelError("an abort while status words are kept is not modelled")
                self.enable = 0
                return
            self.enable = value & 1
            self.run()
        elif offset == REG_RING_BASE_LO and idle:
            self.ring_base = (self.ring_base & ~0xFFFFFFFF) | (value & 0xFFFFFF80)
        elif offset == REG_RING_BASE_HI and idle:
            self.ring_base = (self.ring_base & 0xFFFFFFFF) | value << 32
        elif offset == REG_RING_SIZE and idle:
            self.ring_size = value & 0xFFFF
            self.head = 0
            self.tail = 0
        elif offset == REG_RING_HEAD:
            if (value & 0xFFFF) < self.ring_size:
                self.head = value & 0xFFFF
                self.run()
        elif offset == REG_IRQ_STATUS:
            self.irq_status &= ~value & 7
            if value & 7 == 7:
                self.irq_status_known = True
        elif offset == REG_IRQ_ENABLE:
            self.irq_enable = value & 7
        elif offset == REG_PERF_CTRL and value & 1:
            self.perf_jobs = 0

    def desc_addr(self, index):
        return self.ring_base + DESC_BYTES * index

    # queue

    def run(self):
        """Write the kept status words, then run queued jobs in ring order until the ring is empty,
        the fetch limit is reached or a queue error stops the queue."""
        while self.enable and self.kept:
            index, desc, outcome = self.kept[0]
            if not self.write_status(index, desc, outcome):
                return
            self.kept.pop(0)
        while self.enable and self.fetch_index != self.head:
            if self.fetch_limit is not None:
                if self.fetch_limit == 0:
                    return
                self.fetch_limit -= 1
            index = self.fetch_index
            addr = self.desc_addr(index)
            fetch_rule = self.rule_hit("r", addr, DESC_BYTES)
            if fetch_rule:
                self.later_jobs_undefined(index)
                self.queue_fault(0, fetch_rule.resp, index, addr)
                return
            desc = Descriptor.unpack(self.mem.read_bytes(addr, DESC_BYTES))
            outcome = self.execute(desc)
            self.job_log.append((index, desc, outcome))
            if not self.write_status(index, desc, outcome):
                self.keep_jobs(index, desc, outcome)
                return

    def write_status(self, index, desc, outcome):
        """One status write; False when it fails, which is a queue error."""
        addr = self.desc_addr(index)
        self.status_writes += 1
        status_rule = self.rule_hit("w", addr, BEAT_BYTES)
        if status_rule:
            self.queue_fault(1, status_rule.resp, index, addr)
            return False
        self.mem.write_bytes(addr + 4, outcome.status.to_bytes(4, "little") + outcome.err_addr.to_bytes(8, "little"))
        self.tail = (index + 1) % self.ring_size
        self.last_status = outcome.status
        self.last_status_mask = 0xFFFFFFFF
        if len(outcome.candidates) > 1:
            self.status_choices(addr, outcome)
        self.last_index = index
        self.perf_jobs += 1
        if outcome.status == DONE:
            if desc.irq:
                self.irq_status |= IRQ_JOB_DONE
        else:
            self.irq_status |= IRQ_JOB_ERROR
        return True

    def keep_jobs(self, index, desc, outcome):
        """After a failed status write the job and the jobs in flight behind it finish their work
        and keep their outcomes. Every job queued within three of the failing one is taken as
        fetched, which holds when the fetch of the job two behind is taken before the failing
        write response, so a case must give the memory a write latency to match."""
        self.kept = [(index, desc, outcome)]
        behind = (self.head - index - 1) % self.ring_size
        if self.fetch_limit is not None:
            behind = min(behind, self.fetch_limit)
            self.fetch_limit -= min(2, behind)
        for step in range(1, min(2, behind) + 1):
            later = (index + step) % self.ring_size
            addr = self.desc_addr(later)
            if self.rule_hit("r", addr, DESC_BYTES):
                raise ModelError("a job behind a failed status write meets a fetch error")
            later_desc = Descriptor.unpack(self.mem.read_bytes(addr, DESC_BYTES))
            later_outcome = self.execute(later_desc)
            self.job_log.append((later, later_desc, later_outcome))
            self.kept.append((later, later_desc, later_outcome))

    def status_choices(self, addr, outcome):
        """The descriptor ends with the status of one of two failing bursts. Where such a burst
        starts is free, so ERR_ADDR is left to the script's check against the memory's log."""
        if len(outcome.candidates) != 2:
            raise ModelError("a job may have at most two failing bursts that can end it")
        beats = []
        for rule, status in outcome.candidates:
            data = bytearray(self.mem.read_bytes(addr, BEAT_BYTES))
            data[4:16] = status.to_bytes(4, "little") + rule.lo.to_bytes(8, "little")
            beats.append(int.from_bytes(data, "little"))
        self.choices[addr] = beats
        self.err_addr_unknown.add(addr)
        first, second = (status for _, status in outcome.candidates)
        self.last_status_mask = ~(first ^ second) & 0xFFFFFFFF

    def queue_fault(self, channel, resp, index, addr):
        self.enable = 0
        self.queue_error = 1
        self.irq_status |= IRQ_QUEUE_ERROR
        self.qerr_info = channel | resp << 1 | index << 16
        self.qerr_addr = addr

    def later_jobs_undefined(self, index):
        """Up to two jobs behind a failed descriptor fetch may have done their work without a
        status, and run again when the queue restarts from RING_TAIL."""
        behind = (self.head - index - 1) % self.ring_size
        for step in range(1, min(2, behind) + 1):
            later = (index + step) % self.ring_size
            desc = Descriptor.unpack(self.mem.read_bytes(self.desc_addr(later), DESC_BYTES))
            self.mem.mark_undefined(desc.dst, SLOT_BYTES * desc.n)

    def abort_jobs(self, indices):
        """Jobs in flight at an abort end with their own status or with ABORTED."""
        for index in indices:
            addr = self.desc_addr(index)
            desc = Descriptor.unpack(self.mem.read_bytes(addr, DESC_BYTES))
            aborted = Descriptor.unpack(self.mem.read_bytes(addr, DESC_BYTES))
            aborted.status = pack_status(ABORTED)
            aborted.err_addr = 0
            self.choices[addr] = [int.from_bytes(desc.pack()[0:64], "little"), int.from_bytes(aborted.pack()[0:64], "little")]
            self.mem.mark_undefined(desc.dst, SLOT_BYTES * desc.n)
        self.last_status_mask = 0xFFFFFFFB
        self.irq_status_known = False

    def lose_jobs(self, indices):
        """Jobs cut off by a reset leave their status bytes and destinations undefined."""
        for index in indices:
            addr = self.desc_addr(index)
            desc = Descriptor.unpack(self.mem.read_bytes(addr, DESC_BYTES))
            self.status_unknown.add(addr)
            self.mem.mark_undefined(desc.dst, SLOT_BYTES * desc.n)

    def rule_hit(self, kind, addr, length):
        for rule in self.rules:
            if rule.kind == kind and rule.hits(addr, length):
                return rule
        return None

    # one job

    def bad_descriptor(self, desc):
        fld = self.fld
        if desc.opcode == OP_RESERVED:
            return True
        if desc.log_n == 0 or desc.log_n > self.max_log_n:
            return True
        resident = desc.log_n <= self.log_onchip
        transform = desc.opcode in (OP_FORWARD, OP_INVERSE)
        addresses = [desc.src, desc.dst]
        if desc.opcode == OP_POINTWISE:
            addresses.append(desc.src2)
        align = 64 if resident or not transform else 256
        if any(a % align for a in addresses):
            return True
        if transform and desc.coset and desc.coset_gen >= fld.p:
            return True
        if not resident:
            length = SLOT_BYTES * desc.n
            for source in addresses[0:1] + addresses[2:]:
                if source != desc.dst and overlaps(source, length, desc.dst, length):
                    return True
        return False

    def four_step(self, desc):
        """A transform that passes through memory; it runs with no other job in flight."""
        transform = desc.opcode in (OP_FORWARD, OP_INVERSE)
        return transform and desc.log_n > self.log_onchip and not self.bad_descriptor(desc)

    def chunked(self, desc):
        """A pointwise job of more than one chunk; it runs alone like a four-step transform."""
        return desc.opcode == OP_POINTWISE and desc.log_n > self.log_onchip and not self.bad_descriptor(desc)

    def runs_alone(self, desc):
        return self.four_step(desc) or self.chunked(desc)

    def memory_passes(self, desc):
        """Passes of a four-step job, with the bit-reversal pass of LAYOUT 0."""
        return passes(desc.log_n, self.log_onchip) + (1 if desc.layout == 0 else 0)

    def several_rules_outcome(self, desc, four_step):
        """A job that meets two or more error rules. The rules that fire in the earliest pass (a
        resident job reads its whole source before its first write) are the candidates, and
        the job reports the one whose error response arrives first. Each pass is taken to read
        every element of its input once and to write every element once."""
        length = SLOT_BYTES * desc.n
        sources = [desc.src] + ([desc.src2] if desc.opcode == OP_POINTWISE else [])
        reads = sources + ([desc.dst] if four_step else [])
        touching = [r for r in self.rules
                    if r.kind == "w" and r.hits(desc.dst, length) or r.kind == "r" and any(r.hits(a, length) for a in reads)]
        if len(touching) < 2:
            return None
        if self.chunked(desc):
            raise ModelError("several error rules on a chunked pointwise job")
        for rule in touching:
            if rule.hi - rule.lo >= BEAT_BYTES:
                raise ModelError("each of several error rules must cover one beat")
        for source in sources:
            if not self.mem.is_defined(source, length):
                raise ModelError("job reads an undefined region at %x" % source)
            if any(not self.fld.is_canonical(v) for v in self.mem.read_vector(source, desc.n)):
                raise ModelError("several error rules on a job with a non-canonical element")

        phases = []
        if four_step:
            for pass_index in range(self.memory_passes(desc)):
                phases.append(([desc.src] if pass_index == 0 else [desc.dst], [desc.dst]))
        else:
            phases = [(sources, []), ([], [desc.dst])]

        def hits_in(rule, phase):
            reads, writes = phases[phase]
            bases = reads if rule.kind == "r" else writes
            return sum(1 for base in bases if rule.hits(base, length))

        def firing_phase(rule):
            skip = rule.skip
            for phase in range(len(phases)):
                hits = hits_in(rule, phase)
                if hits > skip:
                    return phase
                skip -= hits
            return None

        fired = {id(rule): firing_phase(rule) for rule in touching}
        reached = [phase for phase in fired.values() if phase is not None]
        if not reached:
            raise ModelError("none of the job's error rules fires")
        last = min(reached)
        for rule in touching:
            earlier_hits = sum(hits_in(rule, phase) for phase in range(last))
            rule.skip -= min(rule.skip, earlier_hits)
            if rule.skip and hits_in(rule, last):
                raise ModelError("a counted rule in the pass that ends the job")

        candidates = []
        for rule in touching:
            if fired[id(rule)] == last:
                channel = 0 if rule.kind == "r" else 1
                candidates.append((rule, pack_status(AXI_ERROR, channel, rule.resp)))
        undefined = four_step or last > 0
        if undefined:
            self.mem.mark_undefined(desc.dst, length)
        rule, status = candidates[0]
        return Outcome(status, rule.lo, dst_undefined=undefined, candidates=candidates)

    def counted_rule_outcome(self, desc, four_step):
        """A rule with a skip count lets that many bursts through first. Each pass of a four-step
        job is taken to read every element of its input once and write every element once."""
        length = SLOT_BYTES * desc.n
        ranges = [desc.src, desc.dst] + ([desc.src2] if desc.opcode == OP_POINTWISE else [])
        touching = [r for r in self.rules if any(r.hits(a, length) for a in ranges)]
        if not any(r.skip for r in touching):
            return None
        if not four_step:
            raise ModelError("a rule with a skip count is for four-step jobs only")
        if len(touching) > 1:
            raise ModelError("a four-step job with a counted rule may meet no other rule")
        rule = touching[0]
        if rule.hi - rule.lo >= BEAT_BYTES or rule.lo % 4096:
            raise ModelError("a counted rule must be one beat that starts a 4 KiB page")
        vector = self.mem.read_vector(desc.src, desc.n)
        if any(not self.fld.is_canonical(v) for v in vector):
            raise ModelError("a counted rule on a job with a non-canonical element")
        for pass_index in range(self.memory_passes(desc)):
            read_base = desc.src if pass_index == 0 else desc.dst
            base = read_base if rule.kind == "r" else desc.dst
            if not rule.hits(base, length):
                continue
            if rule.skip:
                rule.skip -= 1
                continue
            self.mem.mark_undefined(desc.dst, length)
            channel = 0 if rule.kind == "r" else 1
            return Outcome(pack_status(AXI_ERROR, channel, rule.resp), rule.lo, dst_undefined=True)
        raise ModelError("a counted rule must fire within the four-step job it touches")

    def execute(self, desc):
        fld = self.fld
        mem = self.mem
        n = desc.n
        length = SLOT_BYTES * n
        if self.bad_descriptor(desc):
            return Outcome(pack_status(BAD_DESC))
        transform = desc.opcode in (OP_FORWARD, OP_INVERSE)
        if transform and not root_ok(fld, desc.root, desc.log_n):
            return Outcome(pack_status(BAD_ROOT))

        sources = [desc.src] if transform else [desc.src, desc.src2]
        four_step = self.four_step(desc)
        several = self.several_rules_outcome(desc, four_step)
        if several:
            return several
        counted = self.counted_rule_outcome(desc, four_step)
        if counted:
            return counted
        read_hits = []
        for source in sources:
            for rule in self.rules:
                if rule.kind == "r" and rule.hits(source, length):
                    read_hits.append((rule, max(rule.lo, source)))
        for source in sources:
            if not mem.is_defined(source, length):
                raise ModelError("job reads an undefined region at %x" % source)
        if read_hits:
            if len(read_hits) > 1 or read_hits[0][0].hi - read_hits[0][0].lo >= BEAT_BYTES:
                raise ModelError("a read error must hit exactly one beat of one job")
            rule, start = read_hits[0]
            if start % 4096:
                raise ModelError("a read error must start a 4 KiB page so that its burst address is known")
            if four_step and self.rule_hit("w", desc.dst, length):
                raise ModelError("a four-step job may meet its read and write errors in either order")
            resident = desc.log_n <= self.log_onchip
            out = Outcome(pack_status(AXI_ERROR, 0, rule.resp), start)
            out.dst_undefined = not resident
            if out.dst_undefined:
                mem.mark_undefined(desc.dst, length)
            return out

        vectors = [mem.read_vector(source, n) for source in sources]
        offending = [i for i in range(n) if any(not fld.is_canonical(v[i]) for v in vectors)]
        if offending:
            if four_step and self.rule_hit("w", desc.dst, length):
                raise ModelError("a write error of a four-step job may come before or after its non-canonical element")
            out = Outcome(pack_status(NON_CANONICAL, index=offending[0]))
            if desc.log_n > self.log_onchip:
                out.dst_undefined = True
                mem.mark_undefined(desc.dst, length)
            return out

        # later passes read the destination, but only after a clean first pass
        if four_step:
            dst_hits = [rule for rule in self.rules if rule.kind == "r" and rule.hits(desc.dst, length)]
            if dst_hits:
                rule = dst_hits[0]
                start = max(rule.lo, desc.dst)
                if len(dst_hits) > 1 or rule.hi - rule.lo >= BEAT_BYTES or start % 4096:
                    raise ModelError("a read error must hit one beat that starts a 4 KiB page")
                if self.rule_hit("w", desc.dst, length):
                    raise ModelError("a four-step job may meet its read and write errors in either order")
                mem.mark_undefined(desc.dst, length)
                return Outcome(pack_status(AXI_ERROR, 0, rule.resp), start, dst_undefined=True)

        if desc.opcode == OP_POINTWISE:
            result = pointwise(fld, vectors[0], vectors[1])
        else:
            w = fld.from_mont(desc.root)
            g = fld.from_mont(desc.coset_gen) if desc.coset else 1
            if desc.opcode == OP_FORWARD:
                result = forward(fld, vectors[0], w, g, desc.layout)
            else:
                result = inverse(fld, vectors[0], w, g, desc.layout)

        write_rules = [r for r in self.rules if r.kind == "w" and r.hits(desc.dst, length)]
        if write_rules:
            rule = write_rules[0]
            start = max(rule.lo, desc.dst)
            if len(write_rules) > 1 or rule.hi - rule.lo >= BEAT_BYTES or start % 4096:
                raise ModelError("a write error must hit one beat that starts a 4 KiB page")
            mem.mark_undefined(desc.dst, length)
            return Outcome(pack_status(AXI_ERROR, 1, rule.resp), start, dst_undefined=True)

        mem.write_vector(desc.dst, result)
        return Outcome(pack_status(DONE), writes_dst=True, result=result)
