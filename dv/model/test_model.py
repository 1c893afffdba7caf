import json
import os
import random
import re
import subprocess

import galois
import pytest

import bnt_model as bm
import gen_case
import long_case

SMALL_WIDTHS = [16, 32, 64]
CASE_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")


def field(width):
    return bm.Field(width, bm.MODULI[width])


@pytest.mark.parametrize("width", SMALL_WIDTHS)
@pytest.mark.parametrize("log_n", [1, 2, 3, 5, 7])
def test_forward_matches_galois(width, log_n):
    fld = field(width)
    n = 1 << log_n
    rng = random.Random(width * 100 + log_n)
    x = [rng.randrange(fld.p) for _ in range(n)]
    impulse = [0] * n
    impulse[1] = 1
    w = int(galois.ntt(impulse, modulus=fld.p)[1])
    expected = [int(v) for v in galois.ntt(x, modulus=fld.p)]
    assert bm.forward(fld, x, w) == expected
    assert bm.inverse(fld, expected, fld.inverse(w)) == x
    assert [int(v) for v in galois.intt(expected, modulus=fld.p)] == x


@pytest.mark.parametrize("width", SMALL_WIDTHS + [256])
@pytest.mark.parametrize("log_n", [1, 4, 5, 6])
def test_direct_matches_fast(width, log_n):
    fld = field(width)
    n = 1 << log_n
    rng = random.Random(log_n)
    x = [rng.randrange(fld.p) for _ in range(n)]
    w = fld.root_of_unity(n)
    assert bm.ntt_direct(x, w, fld.p) == bm.ntt_fast(x, w, fld.p)


@pytest.mark.parametrize("width", [16, 256])
@pytest.mark.parametrize("layout", [0, 1])
@pytest.mark.parametrize("coset", [0, 1])
def test_inverse_of_forward(width, layout, coset):
    fld = field(width)
    for log_n in (1, 3, 8):
        n = 1 << log_n
        rng = random.Random(n + layout)
        x = [rng.randrange(fld.p) for _ in range(n)]
        x[0] = fld.p - 1
        w = fld.root_of_unity(n)
        g = fld.nonresidue() if coset else 1
        spectrum = bm.forward(fld, x, w, g, layout)
        assert bm.inverse(fld, spectrum, fld.inverse(w), fld.inverse(g), layout) == x


def test_layout_is_bit_reversal():
    fld = field(16)
    n = 16
    x = list(range(n))
    w = fld.root_of_unity(n)
    natural = bm.forward(fld, x, w, layout=0)
    reversed_ = bm.forward(fld, x, w, layout=1)
    for k in range(n):
        assert reversed_[bm.bit_reverse(k, 4)] == natural[k]


def test_coset_definition():
    fld = field(32)
    n = 8
    x = [3, 1, 4, 1, 5, 9, 2, 6]
    w = fld.root_of_unity(n)
    g = 5
    out = bm.forward(fld, x, w, g)
    for k in range(n):
        assert out[k] == sum(x[i] * pow(g, i, fld.p) * pow(w, i * k, fld.p) for i in range(n)) % fld.p


@pytest.mark.parametrize("width", SMALL_WIDTHS + [256])
def test_montgomery_identities(width):
    fld = field(width)
    p = fld.p
    rng = random.Random(width)
    for a, b in [(0, 0), (1, 1), (p - 1, p - 1), (p - 1, 1)] + [(rng.randrange(p), rng.randrange(p)) for _ in range(20)]:
        c = fld.mont_mul(a, b)
        assert 0 <= c < p
        assert c * fld.radix % p == a * b % p
        assert fld.mont_mul(fld.to_mont(a), fld.to_mont(b)) == fld.to_mont(a * b % p)
        assert fld.from_mont(fld.to_mont(a)) == a
    assert fld.mont_minus_one() == fld.to_mont(p - 1)


def test_bls_constant_q():
    q = 0x3D443AB0D7BF2839181B2C170004EC0653BA5BFFFFFE5BFDFFFFFFFEFFFFFFFF
    assert bm.BLS12_381_R * q % (1 << 256) == (1 << 256) - 1


@pytest.mark.parametrize("width", SMALL_WIDTHS + [256])
def test_root_check(width):
    fld = field(width)
    for log_n in (1, 2, 6, 12):
        n = 1 << log_n
        w = fld.root_of_unity(n)
        assert bm.root_ok(fld, fld.to_mont(w), log_n)
        assert bm.root_ok(fld, fld.to_mont(pow(w, 3, fld.p)), log_n)
        assert not bm.root_ok(fld, fld.to_mont(w) + fld.p, log_n)
        assert not bm.root_ok(fld, fld.to_mont(pow(w, 2, fld.p)), log_n)
        if log_n < fld.adicity:
            assert not bm.root_ok(fld, fld.to_mont(fld.root_of_unity(2 * n)), log_n)
    assert bm.root_ok(fld, fld.p - fld.r_mod, 1)
    assert not bm.root_ok(fld, fld.r_mod, 1)


def test_status_packing():
    assert bm.pack_status(bm.DONE) == 1
    assert bm.pack_status(bm.AXI_ERROR, 1, 3) == 0x74
    assert bm.pack_status(bm.NON_CANONICAL, index=0xABCDEF) == 0xABCDEF03
    word = bm.pack_status(bm.AXI_ERROR, 0, 2)
    assert bm.unpack_status(word) == {"code": 4, "channel": 0, "resp": 2, "reserved": 0, "index": 0}


def test_descriptor_packing():
    desc = bm.Descriptor(
        opcode=bm.OP_INVERSE, log_n=12, coset=1, layout=1, irq=1, status=0x55, err_addr=0x1122334455667788,
        src=0x1000, dst=0x2000, src2=0x3000, root=(1 << 255) | 7, coset_gen=9,
    )
    data = desc.pack()
    assert len(data) == 128
    assert int.from_bytes(data[0:4], "little") == 1 | 1 << 2 | 1 << 3 | 12 << 4 | 1 << 9
    assert data[4] == 0x55
    assert data[8:16] == bytes.fromhex("8877665544332211")
    assert int.from_bytes(data[16:24], "little") == 0x1000
    assert int.from_bytes(data[24:32], "little") == 0x2000
    assert int.from_bytes(data[32:40], "little") == 0x3000
    assert data[95] == 0x80 and data[64] == 7
    assert data[96] == 9
    assert bm.Descriptor.unpack(data) == desc


def run_one(block, desc, ring_base=0x100000):
    block.apb_write(bm.REG_CTRL, 0)
    block.apb_write(bm.REG_RING_BASE_LO, ring_base)
    block.apb_write(bm.REG_RING_SIZE, 4)
    block.mem.write_bytes(ring_base, desc.pack())
    block.apb_write(bm.REG_CTRL, 1)
    block.apb_write(bm.REG_RING_HEAD, 1)
    status = int.from_bytes(block.mem.read_bytes(ring_base + 4, 4), "little")
    err_addr = int.from_bytes(block.mem.read_bytes(ring_base + 8, 8), "little")
    return status, err_addr


def small_block():
    block = bm.Block(1, 6, 16, bm.MODULI[16])
    fld = block.fld
    x = [i * 7 % fld.p for i in range(16)]
    block.mem.write_vector(0x10000, x)
    block.mem.write_vector(0x11000, x)
    return block, x


def test_outcome_priority():
    block, x = small_block()
    fld = block.fld
    good_root = fld.to_mont(fld.root_of_unity(16))
    base = dict(opcode=bm.OP_FORWARD, log_n=4, src=0x10000, dst=0x20000, root=good_root)
    assert run_one(block, bm.Descriptor(**base)) == (1, 0)
    assert block.mem.read_vector(0x20000, 16) == bm.forward(fld, x, fld.root_of_unity(16))

    block, x = small_block()
    block.rules.append(bm.ErrRule(0x10000, 0x1003F, "r", 3))
    bad = dict(base, root=fld.r_mod)
    assert run_one(block, bm.Descriptor(**bad)) == (bm.BAD_ROOT, 0)
    assert run_one(bm.Block(1, 6, 16, bm.MODULI[16]), bm.Descriptor(**dict(bad, opcode=3)))[0] == bm.BAD_DESC
    status, err_addr = run_one(block, bm.Descriptor(**base), ring_base=0x200000)
    assert status == bm.pack_status(bm.AXI_ERROR, 0, 3) and err_addr == 0x10000

    block, x = small_block()
    block.mem.write_vector(0x10000 + 32 * 9, [fld.p])
    block.mem.write_vector(0x10000 + 32 * 5, [1 << 16])
    block.mem.write_vector(0x20000, [0xAB] * 16)
    assert run_one(block, bm.Descriptor(**base)) == (bm.pack_status(bm.NON_CANONICAL, index=5), 0)
    assert block.mem.read_vector(0x20000, 16) == [0xAB] * 16

    block, x = small_block()
    block.mem.write_vector(0x10000 + 32 * 9, [fld.p])
    block.mem.write_vector(0x11000 + 32 * 4, [fld.p + 3])
    pw = dict(opcode=bm.OP_POINTWISE, log_n=4, src=0x10000, src2=0x11000, dst=0x20000)
    assert run_one(block, bm.Descriptor(**pw))[0] == bm.pack_status(bm.NON_CANONICAL, index=4)


@pytest.mark.parametrize(
    "change",
    [
        {"opcode": 3},
        {"log_n": 0},
        {"log_n": 13},
        {"log_n": 31},
        {"src": 0x10020},
        {"dst": 0x20010},
        {"coset": 1, "coset_gen": 0x3001},
        {"coset": 1, "coset_gen": 1 << 16},
    ],
)
def test_bad_descriptor(change):
    block, _ = small_block()
    fld = block.fld
    desc = dict(opcode=bm.OP_FORWARD, log_n=4, src=0x10000, dst=0x20000, root=fld.to_mont(fld.root_of_unity(16)))
    desc.update(change)
    assert run_one(block, bm.Descriptor(**desc)) == (bm.BAD_DESC, 0)


def test_pointwise_ignores_root_and_coset():
    block, x = small_block()
    fld = block.fld
    desc = bm.Descriptor(
        opcode=bm.OP_POINTWISE, log_n=4, coset=1, coset_gen=1 << 200, root=1 << 200, src=0x10000, src2=0x11000, dst=0x20000
    )
    assert run_one(block, desc) == (1, 0)
    assert block.mem.read_vector(0x20000, 16) == [fld.mont_mul(a, a) for a in x]


def test_same_destination_later_job_remains():
    block, x = small_block()
    fld = block.fld
    root = fld.p - fld.r_mod
    block.apb_write(bm.REG_RING_BASE_LO, 0x100000)
    block.apb_write(bm.REG_RING_SIZE, 4)
    first = bm.Descriptor(log_n=1, src=0x10000, dst=0x30000, root=root)
    second = bm.Descriptor(log_n=1, src=0x10040, dst=0x30000, root=root)
    block.mem.write_bytes(0x100000, first.pack())
    block.mem.write_bytes(0x100080, second.pack())
    block.apb_write(bm.REG_CTRL, 1)
    block.apb_write(bm.REG_RING_HEAD, 2)
    assert block.tail == 2 and block.perf_jobs == 2
    assert block.mem.read_vector(0x30000, 2) == bm.forward(fld, x[2:4], fld.p - 1)


def test_failed_status_write_keeps_outcomes():
    block = bm.Block(1, 4, 16, 0x3001)
    fld = block.fld
    x = [3, 1, 4, 1]
    block.mem.write_vector(0x20000, x)
    root = fld.to_mont(fld.root_of_unity(4))
    block.apb_write(bm.REG_RING_BASE_LO, 0x100000)
    block.apb_write(bm.REG_RING_SIZE, 8)
    for index in range(3):
        desc = bm.Descriptor(log_n=2, layout=1, irq=1, src=0x20000, dst=0x20000, root=root)
        block.mem.write_bytes(0x100000 + 128 * index, desc.pack())
    block.rules.append(bm.ErrRule(0x100000, 0x10003F, "w", bm.RESP_SLVERR))
    block.apb_write(bm.REG_IRQ_ENABLE, 7)
    block.apb_write(bm.REG_CTRL, 1)
    block.apb_write(bm.REG_RING_HEAD, 3)
    assert block.register(bm.REG_STATUS) == 0x33 and block.register(bm.REG_CTRL) == 0
    assert block.tail == 0 and block.perf_jobs == 0 and block.irq_status == bm.IRQ_QUEUE_ERROR
    assert block.qerr_info == 1 | bm.RESP_SLVERR << 1
    assert all(block.mem.read_bytes(0x100004 + 128 * index, 4) == bytes(4) for index in range(3))
    block.apb_write(bm.REG_RING_SIZE, 4)
    assert block.ring_size == 8

    block.rules = []
    block.apb_write(bm.REG_IRQ_STATUS, 7)
    block.apb_write(bm.REG_CTRL, 1)
    once = bm.forward(fld, x, fld.from_mont(root), layout=1)
    three = bm.forward(fld, bm.forward(fld, once, fld.from_mont(root), layout=1), fld.from_mont(root), layout=1)
    assert block.mem.read_vector(0x20000, 4) == three
    assert block.register(bm.REG_STATUS) == 0 and block.tail == 3 and block.perf_jobs == 3
    assert block.last_index == 2 and block.irq_status == bm.IRQ_JOB_DONE
    assert block.status_writes == 4 and len(block.job_log) == 3


def test_kept_status_write_fails_again():
    block = bm.Block(1, 4, 16, 0x3001)
    root = block.fld.to_mont(block.fld.root_of_unity(2))
    block.apb_write(bm.REG_RING_BASE_LO, 0x100000)
    block.apb_write(bm.REG_RING_SIZE, 8)
    for index in range(4):
        desc = bm.Descriptor(log_n=1, src=0x20000, dst=0x30000 + 0x1000 * index, root=root)
        block.mem.write_bytes(0x100000 + 128 * index, desc.pack())
    block.rules.append(bm.ErrRule(0x100080, 0x1000BF, "w", bm.RESP_DECERR))
    block.apb_write(bm.REG_CTRL, 1)
    block.apb_write(bm.REG_RING_HEAD, 3)
    assert block.tail == 1 and block.register(bm.REG_STATUS) == 0x23
    block.apb_write(bm.REG_RING_HEAD, 4)
    block.apb_write(bm.REG_CTRL, 1)
    assert block.tail == 1 and block.register(bm.REG_STATUS) == 0x23 and block.status_writes == 3
    block.rules = []
    block.apb_write(bm.REG_CTRL, 1)
    assert block.tail == 4 and block.register(bm.REG_STATUS) == 0 and len(block.job_log) == 4
    block.rules.append(bm.ErrRule(0x100200, 0x10023F, "w", bm.RESP_SLVERR))
    block.apb_write(bm.REG_RING_HEAD, 5)
    assert block.register(bm.REG_STATUS) == 0x13
    with pytest.raises(bm.ModelError):
        block.apb_write(bm.REG_CTRL, 2)


def test_ring_registers():
    block = bm.Block(4, 12, 256, bm.BLS12_381_R)
    assert block.register(bm.REG_CAPS) == 4 | 12 << 8 | 24 << 16
    block.apb_write(bm.REG_RING_BASE_LO, 0x12345FFF)
    assert block.register(bm.REG_RING_BASE_LO) == 0x12345F80
    block.apb_write(bm.REG_RING_SIZE, 8)
    block.apb_write(bm.REG_RING_HEAD, 8)
    assert block.head == 0
    block.apb_write(bm.REG_CTRL, 1)
    block.apb_write(bm.REG_RING_SIZE, 4)
    assert block.ring_size == 8


# four-step transforms

@pytest.mark.parametrize(
    "log_onchip, width, expected",
    [(4, 16, 6), (5, 32, 9), (6, 16, 12), (8, 16, 12), (8, 32, 18), (12, 16, 12), (12, 32, 24), (12, 64, 24), (12, 256, 24)],
)
def test_max_log_n_default(log_onchip, width, expected):
    block = bm.Block(2, log_onchip, width, bm.MODULI[width])
    assert block.max_log_n == expected
    assert block.register(bm.REG_CAPS) == 2 | log_onchip << 8 | expected << 16


def test_passes():
    assert [bm.passes(log_n, 6) for log_n in (1, 6, 7, 9, 10, 12)] == [1, 1, 2, 2, 3, 3]
    assert [bm.passes(log_n, 12) for log_n in (12, 13, 16, 21, 22, 24)] == [1, 2, 2, 2, 3, 3]


def galois_root(p, n):
    impulse = [0] * n
    impulse[1] = 1
    return int(galois.ntt(impulse, modulus=p)[1])


@pytest.mark.parametrize("log_onchip, width, log_n", [(4, 16, 5), (4, 16, 6), (5, 32, 6), (5, 32, 8), (5, 32, 9), (6, 16, 10)])
def test_four_step_jobs_match_galois(log_onchip, width, log_n):
    block = bm.Block(1, log_onchip, width, bm.MODULI[width])
    fld = block.fld
    n = 1 << log_n
    rng = random.Random(width * 100 + log_n)
    x = [rng.randrange(fld.p) for _ in range(n)]
    x[0], x[1], x[n - 1] = 0, 1, fld.p - 1
    w = galois_root(fld.p, n)
    block.mem.write_vector(0x200000, x)

    forward = bm.Descriptor(opcode=bm.OP_FORWARD, log_n=log_n, layout=1, src=0x200000, dst=0x400000, root=fld.to_mont(w))
    assert block.four_step(forward)
    assert run_one(block, forward) == (bm.DONE, 0)
    out = block.mem.read_vector(0x400000, n)
    assert [out[bm.bit_reverse(k, log_n)] for k in range(n)] == [int(v) for v in galois.ntt(x, modulus=fld.p)]

    inverse = bm.Descriptor(opcode=bm.OP_INVERSE, log_n=log_n, layout=1, src=0x400000, dst=0x600000, root=fld.to_mont(fld.inverse(w)))
    assert run_one(block, inverse) == (bm.DONE, 0)
    assert block.mem.read_vector(0x600000, n) == x

    spectrum = [rng.randrange(fld.p) for _ in range(n)]
    block.mem.write_vector(0x800000, [spectrum[bm.bit_reverse(k, log_n)] for k in range(n)])
    assert run_one(block, bm.Descriptor(**dict(vars(inverse), src=0x800000, dst=0xA00000))) == (bm.DONE, 0)
    assert block.mem.read_vector(0xA00000, n) == [int(v) for v in galois.intt(spectrum, modulus=fld.p)]


def four_step_block():
    """A build with LOG_ONCHIP 4 (MAX_LOG_N 6), a 64-element source at 0x10000 and a marked destination at 0x20000."""
    block = bm.Block(1, 4, 16, bm.MODULI[16])
    fld = block.fld
    x = [i * 5 % fld.p for i in range(64)]
    block.mem.write_vector(0x10000, x)
    block.mem.write_vector(0x20000, [0xAB] * 64)
    return block, x


def four_step_desc(block, **change):
    fld = block.fld
    log_n = change.get("log_n", 5)
    desc = dict(opcode=bm.OP_FORWARD, log_n=log_n, layout=1, src=0x10000, dst=0x20000, root=fld.to_mont(fld.root_of_unity(1 << log_n)))
    desc.update(change)
    return bm.Descriptor(**desc)


@pytest.mark.parametrize(
    "change",
    [
        {"log_n": 7},
        {"src": 0x10040},
        {"dst": 0x200C0},
        {"dst": 0x10200},
        {"dst": 0x10000, "src": 0x10100},
        {"dst": 0x10300},
        {"layout": 0, "dst": 0x20040},
        {"opcode": bm.OP_INVERSE, "layout": 0, "src": 0x10080},
        {"coset": 1, "coset_gen": 0x3001},
        {"opcode": bm.OP_INVERSE, "coset": 1, "coset_gen": 1 << 16, "layout": 0},
        {"opcode": bm.OP_POINTWISE, "src2": 0x20040},
        {"opcode": bm.OP_POINTWISE, "src": 0x20200, "src2": 0x20000},
        {"opcode": bm.OP_POINTWISE, "log_n": 6, "src2": 0x207C0},
        {"opcode": bm.OP_POINTWISE, "src2": 0x10020},
        {"layout": 0, "root": 1, "src": 0x10040},
        {"coset": 1, "coset_gen": 0x3001, "root": 1},
    ],
)
def test_four_step_bad_descriptor(change):
    block, x = four_step_block()
    assert run_one(block, four_step_desc(block, **change)) == (bm.BAD_DESC, 0)
    assert block.mem.read_vector(0x10000, 64) == x
    assert block.mem.read_vector(0x20000, 64) == [0xAB] * 64


@pytest.mark.parametrize(
    "change",
    [
        {"src": 0x10100},
        {"dst": 0x20100},
        {"dst": 0x10400},
        {"log_n": 6},
        {"log_n": 4, "layout": 0, "src": 0x10040, "dst": 0x10080},
        {"opcode": bm.OP_POINTWISE, "log_n": 4, "src2": 0x10040, "dst": 0x10000},
        {"layout": 0},
        {"opcode": bm.OP_INVERSE, "layout": 0, "dst": 0x10000},
        {"coset": 1, "coset_gen": 1},
        {"opcode": bm.OP_INVERSE, "coset": 1, "coset_gen": 0x3000, "layout": 0, "log_n": 6},
        {"opcode": bm.OP_POINTWISE, "src": 0x10040, "src2": 0x10000, "dst": 0x20040},
        {"opcode": bm.OP_POINTWISE, "src": 0x20000, "src2": 0x20000},
        {"opcode": bm.OP_POINTWISE, "log_n": 6, "src2": 0x20000, "dst": 0x20000, "root": 1 << 200, "coset": 1, "coset_gen": 1 << 200},
    ],
)
def test_four_step_rule_boundaries(change):
    block, _ = four_step_block()
    assert run_one(block, four_step_desc(block, **change)) == (bm.DONE, 0)


def test_four_step_in_place():
    block, x = four_step_block()
    fld = block.fld
    desc = four_step_desc(block, dst=0x10000)
    assert block.four_step(desc)
    assert run_one(block, desc) == (bm.DONE, 0)
    assert block.mem.read_vector(0x10000, 32) == bm.forward(fld, x[:32], fld.root_of_unity(32), layout=1)


@pytest.mark.parametrize("offenders, lowest", [([31], 31), ([16, 8], 8), ([24, 3, 30], 3)])
def test_four_step_non_canonical(offenders, lowest):
    block, _ = four_step_block()
    fld = block.fld
    for number, index in enumerate(offenders):
        block.mem.write_vector(0x10000 + 32 * index, [fld.p if number % 2 else 1 << 16])
    assert run_one(block, four_step_desc(block)) == (bm.pack_status(bm.NON_CANONICAL, index=lowest), 0)
    assert not block.mem.is_defined(0x20000, 32 * 32)
    assert block.mem.is_defined(0x20000 + 32 * 32, 32 * 32)


def test_four_step_bad_root_leaves_destination():
    block, _ = four_step_block()
    fld = block.fld
    block.mem.write_vector(0x10000 + 32 * 4, [fld.p])
    half = fld.to_mont(fld.root_of_unity(16))
    assert run_one(block, four_step_desc(block, root=half)) == (bm.BAD_ROOT, 0)
    assert block.mem.is_defined(0x20000, 32 * 32)
    assert block.mem.read_vector(0x20000, 64) == [0xAB] * 64


def test_four_step_errors_on_destination():
    block, _ = four_step_block()
    block.rules.append(bm.ErrRule(0x21000, 0x2103F, "r", 2))
    desc = four_step_desc(block, dst=0x20C00, log_n=6)
    assert run_one(block, desc) == (bm.pack_status(bm.AXI_ERROR, 0, 2), 0x21000)
    assert not block.mem.is_defined(0x20C00, 32 * 64)

    block, _ = four_step_block()
    fld = block.fld
    block.rules.append(bm.ErrRule(0x21000, 0x2103F, "r", 2))
    block.mem.write_vector(0x10000 + 32 * 60, [fld.p])
    assert run_one(block, desc) == (bm.pack_status(bm.NON_CANONICAL, index=60), 0)

    block, _ = four_step_block()
    block.rules.append(bm.ErrRule(0x21000, 0x2103F, "w", 3))
    block.mem.write_vector(0x10000 + 32 * 60, [block.fld.p])
    with pytest.raises(bm.ModelError):
        run_one(block, desc)



def test_two_failing_bursts():
    # two reads of one resident job: either can end it
    block, _ = small_block()
    block.rules += [bm.ErrRule(0x10000, 0x1003F, "r", 2), bm.ErrRule(0x10100, 0x1013F, "r", 3)]
    desc = bm.Descriptor(opcode=bm.OP_FORWARD, log_n=4, src=0x10000, dst=0x30000,
                         root=block.fld.to_mont(block.fld.root_of_unity(16)))
    run_one(block, desc)
    outcome = block.job_log[-1][2]
    assert [status for _, status in outcome.candidates] == [bm.pack_status(bm.AXI_ERROR, 0, 2),
                                                            bm.pack_status(bm.AXI_ERROR, 0, 3)]
    assert len(block.choices[0x100000]) == 2 and 0x100000 in block.err_addr_unknown
    assert block.last_status_mask == ~(0x44 ^ 0x64) & 0xFFFFFFFF
    assert block.mem.is_defined(0x30000, 32 * 16)

    # a resident job reads its whole source before its first write, so the read ends it
    block, _ = small_block()
    block.rules += [bm.ErrRule(0x30000, 0x3003F, "w", 3), bm.ErrRule(0x10100, 0x1013F, "r", 2)]
    assert run_one(block, desc) == (bm.pack_status(bm.AXI_ERROR, 0, 2), 0x10100)
    assert len(block.job_log[-1][2].candidates) == 1

    # four-step: a read of the column pass ends the job, and a write of the same pass may or may
    # not be issued first, so a count on it is left undecided
    block, _ = four_step_block()
    block.rules += [bm.ErrRule(0x20000, 0x2003F, "w", 3, skip=1), bm.ErrRule(0x10200, 0x1023F, "r", 2)]
    with pytest.raises(bm.ModelError):
        run_one(block, four_step_desc(block))

    # four-step: a read of the column pass and a read of the row pass, so the column pass ends it
    block, _ = four_step_block()
    block.rules += [bm.ErrRule(0x20000, 0x2003F, "r", 3), bm.ErrRule(0x10200, 0x1023F, "r", 2)]
    assert run_one(block, four_step_desc(block)) == (bm.pack_status(bm.AXI_ERROR, 0, 2), 0x10200)
    assert len(block.job_log[-1][2].candidates) == 1
    assert not block.mem.is_defined(0x20000, 32 * 32)

    # four-step: both in the row pass
    block, _ = four_step_block()
    block.rules += [bm.ErrRule(0x20000, 0x2003F, "w", 3, skip=1), bm.ErrRule(0x20200, 0x2023F, "r", 2)]
    run_one(block, four_step_desc(block))
    assert [status for _, status in block.job_log[-1][2].candidates] == [bm.pack_status(bm.AXI_ERROR, 1, 3),
                                                                        bm.pack_status(bm.AXI_ERROR, 0, 2)]
    assert block.rules[0].skip == 0

    # a non-canonical element with two rules is left undecided
    block, _ = small_block()
    block.mem.write_vector(0x10000 + 32 * 3, [block.fld.p])
    block.rules += [bm.ErrRule(0x10000, 0x1003F, "r", 2), bm.ErrRule(0x10100, 0x1013F, "r", 3)]
    with pytest.raises(bm.ModelError):
        run_one(block, desc)

def hazard_case(first_log_n):
    return {"build": {"lanes": 1, "log_onchip": 4, "field_w": 16}, "ring": {"base": "100000", "size": 8},
            "buffers": {"a": {"addr": "200000", "n": 32, "fill": "random"}, "b": {"addr": "201000", "n": 32},
                        "c": {"addr": "202000", "n": 16, "fill": "random"}},
            "steps": [{"op": "jobs", "jobs": [{"type": "forward", "log_n": first_log_n, "layout": 1, "src": "a", "dst": "b"},
                                              {"type": "forward", "log_n": 4, "src": "c", "dst": "a"}]}]}


def test_four_step_job_runs_alone():
    generator = gen_case.Generator(hazard_case(5), "alone")
    generator.generate()
    assert [outcome.status for _, _, outcome in generator.block.job_log] == [bm.DONE, bm.DONE]
    with pytest.raises(gen_case.CaseError):
        gen_case.Generator(hazard_case(4), "together").generate()

    case = hazard_case(5)
    case["buffers"]["d"] = {"addr": "203000", "n": 16}
    case["steps"][0]["jobs"].insert(0, {"type": "forward", "log_n": 4, "src": "a", "dst": "d"})
    gen_case.Generator(case, "alone_between").generate()


def test_random_jobs_stay_resident():
    case = {"build": {"lanes": 1, "log_onchip": 4, "field_w": 16}, "ring": {"base": "100000", "size": 8},
            "buffers": {"p%d" % i: {"addr": "%x" % (0x200000 + 0x1000 * i), "n": 16, "fill": "random"} for i in range(4)},
            "steps": [{"op": "random", "pool": ["p0", "p1", "p2", "p3"], "batches": 8, "batch": 5, "seed": 3}]}
    generator = gen_case.Generator(case, "random_resident")
    generator.generate()
    assert generator.block.max_log_n == 6
    sizes = [desc.log_n for _, desc, _ in generator.block.job_log]
    assert len(sizes) >= 8 and max(sizes) == 4



# natural layout, coset and chunked pointwise jobs above the scratchpad size

def galois_spectrum(x, g, p):
    return [int(v) for v in galois.ntt([a * pow(g, i, p) % p for i, a in enumerate(x)], modulus=p)]


def placed(values, layout):
    if layout == 0:
        return list(values)
    bits = len(values).bit_length() - 1
    out = [0] * len(values)
    for k, value in enumerate(values):
        out[bm.bit_reverse(k, bits)] = value
    return out


@pytest.mark.parametrize("coset", [0, 1])
@pytest.mark.parametrize("layout", [0, 1])
@pytest.mark.parametrize("log_onchip, width, log_n", [(4, 16, 5), (4, 16, 6), (5, 32, 7), (5, 32, 9), (6, 16, 10)])
def test_four_step_layouts_match_galois(log_onchip, width, log_n, layout, coset):
    block = bm.Block(2, log_onchip, width, bm.MODULI[width])
    fld = block.fld
    p = fld.p
    n = 1 << log_n
    rng = random.Random(log_n * 1000 + width * 10 + layout * 2 + coset)
    x = [rng.randrange(p) for _ in range(n)]
    x[0], x[1], x[n - 1] = 0, 1, p - 1
    w = galois_root(p, n)
    g = fld.nonresidue() if coset else 1
    block.mem.write_vector(0x200000, x)

    forward = bm.Descriptor(opcode=bm.OP_FORWARD, log_n=log_n, layout=layout, coset=coset, src=0x200000, dst=0x400000,
                            root=fld.to_mont(w), coset_gen=fld.to_mont(g))
    assert block.four_step(forward)
    assert run_one(block, forward) == (bm.DONE, 0)
    assert block.mem.read_vector(0x400000, n) == placed(galois_spectrum(x, g, p), layout)

    inverse = bm.Descriptor(opcode=bm.OP_INVERSE, log_n=log_n, layout=layout, coset=coset, src=0x400000, dst=0x400000,
                            root=fld.to_mont(fld.inverse(w)), coset_gen=fld.to_mont(fld.inverse(g)))
    assert run_one(block, inverse) == (bm.DONE, 0)
    assert block.mem.read_vector(0x400000, n) == x

    spectrum = [rng.randrange(p) for _ in range(n)]
    block.mem.write_vector(0x800000, placed(spectrum, layout))
    assert run_one(block, bm.Descriptor(**dict(vars(inverse), src=0x800000, dst=0xA00000))) == (bm.DONE, 0)
    g_inv = fld.inverse(g)
    expected = [int(v) * pow(g_inv, i, p) % p for i, v in enumerate(galois.intt(spectrum, modulus=p))]
    assert block.mem.read_vector(0xA00000, n) == expected


@pytest.mark.parametrize("opcode, layout", [(bm.OP_FORWARD, 0), (bm.OP_INVERSE, 0), (bm.OP_INVERSE, 1)])
@pytest.mark.parametrize("offenders, lowest", [([63], 63), ([32, 2], 2), ([7, 40, 1], 1)])
def test_four_step_layout_non_canonical(opcode, layout, offenders, lowest):
    block, _ = four_step_block()
    fld = block.fld
    for number, index in enumerate(offenders):
        block.mem.write_vector(0x10000 + 32 * index, [fld.p + number if number % 2 else 1 << 16])
    desc = four_step_desc(block, opcode=opcode, layout=layout, coset=1, coset_gen=fld.r_mod, log_n=6)
    assert run_one(block, desc) == (bm.pack_status(bm.NON_CANONICAL, index=lowest), 0)
    assert not block.mem.is_defined(0x20000, 32 * 64)


def test_four_step_layout_bad_root():
    block, x = four_step_block()
    fld = block.fld
    half = fld.to_mont(fld.root_of_unity(16))
    desc = four_step_desc(block, opcode=bm.OP_INVERSE, layout=0, coset=1, coset_gen=fld.r_mod, root=half)
    assert run_one(block, desc) == (bm.BAD_ROOT, 0)
    assert block.mem.is_defined(0x20000, 32 * 64)
    assert block.mem.read_vector(0x20000, 64) == [0xAB] * 64


def test_bit_reversal_pass_is_counted():
    """A destination read that the transform passes let through falls in the bit-reversal pass of LAYOUT 0."""
    block, _ = four_step_block()
    block.rules.append(bm.ErrRule(0x20000, 0x2003F, "r", 2, skip=1))
    assert run_one(block, four_step_desc(block, layout=0)) == (bm.pack_status(bm.AXI_ERROR, 0, 2), 0x20000)
    assert not block.mem.is_defined(0x20000, 32 * 32)

    block, _ = four_step_block()
    block.rules.append(bm.ErrRule(0x20000, 0x2003F, "r", 2, skip=1))
    with pytest.raises(bm.ModelError):
        run_one(block, four_step_desc(block, layout=1))
    assert block.memory_passes(four_step_desc(block, layout=0, log_n=6)) == 4


def test_chunked_pointwise():
    block, x = four_step_block()
    fld = block.fld
    y = [(i * 11 + 3) % fld.p for i in range(64)]
    block.mem.write_vector(0x30000, y)
    desc = bm.Descriptor(opcode=bm.OP_POINTWISE, log_n=6, src=0x10000, src2=0x30000, dst=0x30000)
    assert block.chunked(desc) and block.runs_alone(desc) and not block.four_step(desc)
    assert run_one(block, desc) == (bm.DONE, 0)
    assert block.mem.read_vector(0x30000, 64) == [fld.mont_mul(a, b) for a, b in zip(x, y)]

    block, x = four_step_block()
    block.mem.write_vector(0x30000, y)
    block.mem.write_vector(0x30000 + 32 * 40, [fld.p])
    block.mem.write_vector(0x10000 + 32 * 33, [1 << 16])
    block.mem.write_vector(0x10000 + 32 * 50, [fld.p])
    assert run_one(block, desc) == (bm.pack_status(bm.NON_CANONICAL, index=33), 0)
    assert not block.mem.is_defined(0x30000, 32 * 64)

    block, x = four_step_block()
    block.mem.write_vector(0x10000 + 32 * 9, [fld.p])
    single = bm.Descriptor(opcode=bm.OP_POINTWISE, log_n=4, src=0x10000, src2=0x10000, dst=0x20000)
    assert not block.chunked(single)
    assert run_one(block, single) == (bm.pack_status(bm.NON_CANONICAL, index=9), 0)
    assert block.mem.read_vector(0x20000, 64) == [0xAB] * 64


def chunked_case(first_log_n):
    return {"build": {"lanes": 1, "log_onchip": 4, "field_w": 16}, "ring": {"base": "100000", "size": 8},
            "buffers": {"a": {"addr": "200000", "n": 32, "fill": "random"}, "b": {"addr": "201000", "n": 32},
                        "c": {"addr": "202000", "n": 16, "fill": "random"}},
            "steps": [{"op": "jobs", "jobs": [{"type": "pointwise", "log_n": first_log_n, "src": "a", "src2": "a", "dst": "b"},
                                              {"type": "forward", "log_n": 4, "src": "c", "dst": "a"}]}]}


def test_chunked_pointwise_runs_alone():
    generator = gen_case.Generator(chunked_case(5), "chunked_alone")
    generator.generate()
    assert [outcome.status for _, _, outcome in generator.block.job_log] == [bm.DONE, bm.DONE]
    with pytest.raises(gen_case.CaseError):
        gen_case.Generator(chunked_case(4), "chunk_together").generate()



@pytest.mark.parametrize("kind, layout, coset", [("inverse", 1, 1), ("inverse", 0, 1), ("forward", 0, 1), ("forward", 1, 0)])
def test_long_case_samples(kind, layout, coset):
    case = {"build": {"lanes": 4, "log_onchip": 4, "field_w": 32}, "config": [150, 20, 20, 1, 3], "seed": 9,
            "log_n": 6, "job": {"type": kind, "layout": layout, "coset": coset}, "samples": 8, "round_trip": True}
    generator = long_case.LongCase(case, "long_small")
    generator.generate()
    lines = generator.script().split("\n")
    fld = generator.fld
    source = long_case.seeded_elements(9, 0, 64, fld)
    desc = generator.descriptors[0]
    w = fld.from_mont(desc.root)
    g = fld.from_mont(desc.coset_gen) if coset else 1
    if kind == "inverse":
        expected = bm.inverse(fld, source, w, g, layout)
    else:
        expected = bm.forward(fld, source, w, g, layout)
    start = lines.index([line for line in lines if line.startswith("# sampled outputs")][0])
    checked = 0
    for line in lines[start + 1 :]:
        if not line.startswith("check "):
            break
        _, addr, beat, mask = line.split(" ")
        addr = int(addr, 16)
        element = (addr - long_case.BIG_DST) // bm.SLOT_BYTES
        if int(mask, 16) >> 256:
            element += 1
        shift = 256 * (element % 2)
        assert int(beat, 16) >> shift & bm.SLOT_MASK == expected[element]
        checked += 1
    assert checked == 8
    assert sum(line.startswith("checkfill %x " % long_case.BIG_DST) for line in lines) == 1


# scenario script syntax

HEX = re.compile(r"^[0-9a-f]+$")
DEC = re.compile(r"^[0-9]+$")
BEAT = re.compile(r"^[0-9a-f]{128}$")
COMMANDS = {
    "config": ["dec", "dec", "dec", "bit", "dec", "bit?"],
    "mem": ["addr", "beat"],
    "apbw": ["hex", "hex32"],
    "apbr": ["hex", "hex32", "hex32"],
    "show": ["hex", "label"],
    "poll": ["hex", "hex32", "hex32", "dec"],
    "irq": ["bit", "dec"],
    "idle": ["dec"],
    "check": ["addr", "beat", "beat"],
    "checkany": ["addr", "beat", "beat", "beat"],
    "err": ["hex", "hex", "kind", "resp", "dec?", "dec?"],
    "delay": ["hex", "hex", "kind", "dec"],
    "delayclear": [],
    "wrorder": ["hex", "hex", "hex", "hex"],
    "ordercheck": [],
    "errlog": [],
    "watch": ["kind", "hex", "hex"],
    "waitacc": ["dec", "dec"],
    "watchcount": ["dec"],
    "arhold": ["hex", "hex"],
    "arfree": [],
    "errclear": [],
    "reset": ["dec"],
    "statwait": ["dec", "dec"],
    "period": ["dec", "dec", "dec"],
    "cycles": ["label"],
    "stallcheck": ["dec"],
    "utilization": ["dec"],
    "apberr": ["kind", "hex", "hex32", "bit"],
    "rocheck": ["hex", "hex32"],
    "end": [],
}


def token_ok(kind, token):
    if kind == "dec":
        return bool(DEC.match(token))
    if kind == "bit":
        return token in ("0", "1")
    if kind == "hex":
        return bool(HEX.match(token))
    if kind == "hex32":
        return bool(HEX.match(token)) and int(token, 16) < 1 << 32
    if kind == "addr":
        return bool(HEX.match(token)) and int(token, 16) % 64 == 0
    if kind == "beat":
        return bool(BEAT.match(token))
    if kind == "kind":
        return token in ("r", "w")
    if kind == "resp":
        return token in ("2", "3")
    return bool(token) and " " not in token


def parse_script(text):
    """Return (commands, checks) or raise AssertionError naming the bad line."""
    commands = 0
    checks = 0
    ended = False
    for number, line in enumerate(text.split("\n"), 1):
        if not line or line.startswith("#"):
            continue
        assert not ended, "line %d after end" % number
        tokens = line.split(" ")
        assert tokens[0] in COMMANDS or tokens[0] == "errfirst", "line %d: unknown command %s" % (number, tokens[0])
        if tokens[0] == "errfirst":
            count = len(tokens[4:]) // 4
            assert len(tokens) >= 8 and len(tokens) % 4 == 0 and tokens[3] == str(count), "line %d: errfirst" % number
            kinds = ["addr", "bit", "dec"] + ["kind", "hex", "hex", "hex32"] * count
        else:
            kinds = COMMANDS[tokens[0]]
        required = len([kind for kind in kinds if not kind.endswith("?")])
        assert required <= len(tokens) - 1 <= len(kinds), "line %d: %d arguments" % (number, len(tokens) - 1)
        for kind, token in zip(kinds, tokens[1:]):
            assert token_ok(kind.rstrip("?"), token), "line %d: bad %s %s" % (number, kind, token)
        commands += 1
        if tokens[0] in ("apbr", "poll", "irq", "check", "checkany", "statwait", "period", "waitacc", "watchcount", "stallcheck", "apberr",
                         "rocheck", "ordercheck", "errfirst", "utilization"):
            checks += 1
        if tokens[0] == "end":
            ended = True
    return commands, checks


def test_parser_rejects_bad_lines():
    with pytest.raises(AssertionError):
        parse_script("check 40 00 ff\n")
    with pytest.raises(AssertionError):
        parse_script("apbw 10\n")
    with pytest.raises(AssertionError):
        parse_script("mem 20 " + "0" * 128 + "\n")
    with pytest.raises(AssertionError):
        parse_script("err 0 3f r 2 1 1 1\n")
    with pytest.raises(AssertionError):
        parse_script("errfirst 100080 1 2 r 1000 103f 24\n")
    assert parse_script("err 0 3f r 2\nerr 0 3f w 3 4\nerr 0 3f w 3 0 500\nwatch r 40 7f\nwaitacc 2 100\n") == (5, 1)
    assert parse_script("config 1 1 0 1 5 1\ndelay 0 3f w 9\nwrorder 0 3f 40 7f\nordercheck\n"
                        "errfirst 100080 1 2 r 1000 103f 24 w 2000 203f 34\n") == (5, 2)
    assert parse_script("# x\n\napbr 0 424e5401 ffffffff\nend\n") == (2, 1)


@pytest.mark.parametrize("name", gen_case.case_names(CASE_DIR))
def test_case_generates(name, tmp_path):
    with open(os.path.join(CASE_DIR, name + ".json")) as handle:
        case = json.load(handle)
    generator = gen_case.Generator(case, name)
    generator.generate()
    commands, checks = parse_script(generator.script())
    assert checks > 0
    params = dict(line.split("=", 1) for line in generator.params().split())
    assert set(params) == {"LANES", "LOG_ONCHIP", "FIELD_W", "MODULUS"}
    assert re.match(r"^256'h[0-9a-f]{64}$", params["MODULUS"])


def test_abort_idle_and_repeat():
    case = {"build": {"lanes": 1, "log_onchip": 4, "field_w": 16}, "ring": {"base": "100000", "size": 4},
            "buffers": {"a": {"addr": "200000", "n": 4, "fill": "random"}, "b": {"addr": "201000", "n": 4}},
            "steps": [{"op": "jobs", "wait": False, "jobs": [{"type": "forward", "log_n": 2, "src": "a", "dst": "b"}]},
                      {"op": "abort", "in_flight": 1, "idle": 37, "writes": 2}]}
    generator = gen_case.Generator(case, "abort_options")
    generator.generate()
    lines = generator.script().split("\n")
    start = lines.index("poll 14 10 70 400000")
    assert lines[start + 1 : start + 4] == ["idle 37", "apbw 10 2", "apbw 10 2"]
    assert any(line.startswith("checkany ") for line in lines)


@pytest.fixture(scope="module")
def ntt_inverse(tmp_path_factory):
    source = os.path.join(os.path.dirname(os.path.abspath(__file__)), "ntt_inverse.c")
    program = str(tmp_path_factory.mktemp("ntt_inverse") / "ntt_inverse")
    subprocess.run([os.environ.get("CC", "cc"), "-std=gnu11", "-O2", "-Wall", "-Wextra", "-Werror", "-o", program,
                    source], check=True)
    return program


@pytest.mark.parametrize("width", SMALL_WIDTHS)
@pytest.mark.parametrize("log_n", [1, 2, 5, 8])
@pytest.mark.parametrize("coset", [0, 1])
def test_ntt_inverse_matches_model(ntt_inverse, tmp_path, width, log_n, coset):
    fld = field(width)
    n = 1 << log_n
    w = fld.inverse(fld.root_of_unity(n))
    g = fld.inverse(fld.nonresidue()) if coset else 1
    path = tmp_path / "inverse.hex"
    subprocess.run([ntt_inverse, "%x" % fld.p, str(width), str(log_n), "5", "%x" % w, "%x" % g, str(path)], check=True)
    values = [int(line, 16) for line in path.read_text().split()]
    assert values == bm.inverse(fld, long_case.seeded_elements(5, 0, n, fld), w, g)


def test_ntt_inverse_rejects_bad_root(ntt_inverse, tmp_path):
    fld = field(32)
    root = fld.root_of_unity(1 << 4)
    result = subprocess.run([ntt_inverse, "%x" % fld.p, "32", "5", "1", "%x" % root, "1", str(tmp_path / "x.hex")],
                            capture_output=True)
    assert result.returncode != 0


@pytest.mark.parametrize("reference", ["check", "source"])
def test_long_case_reference(ntt_inverse, tmp_path, reference):
    kind = "inverse" if reference == "check" else "forward"
    case = {"build": {"lanes": 4, "log_onchip": 4, "field_w": 64}, "config": [150, 20, 20, 1, 3], "seed": 9,
            "log_n": 6, "job": {"type": kind, "layout": 0, "coset": 1}, "samples": 5, "reference": reference}
    generator = long_case.LongCase(case, "long_small", ntt_inverse, str(tmp_path))
    generator.generate()
    fld = generator.fld
    desc = generator.descriptors[0]
    w = fld.from_mont(desc.root)
    g = fld.from_mont(desc.coset_gen)
    if kind == "forward":
        w, g = fld.inverse(w), fld.inverse(g)
    values = [int(line, 16) for line in (tmp_path / "long_small.hex").read_text().split()]
    assert values == bm.inverse(fld, long_case.seeded_elements(9, 0, 64, fld), w, g)
    lines = generator.script().split("\n")
    command = "checkfile" if reference == "check" else "loadfile"
    assert "%s %x 64 %s" % (command, long_case.BIG_DST, tmp_path / "long_small.hex") in lines
    if reference == "source":
        assert lines[-3:] == ["checkfill %x 64 9" % long_case.BIG_DST, "end", ""]
        assert not any(line.startswith("fill ") for line in lines)


def utilization_case(steps):
    return {"build": {"lanes": 1, "log_onchip": 4, "field_w": 16}, "ring": {"base": "100000", "size": 4},
            "buffers": {"a": {"addr": "200000", "n": 4, "fill": "random"}, "b": {"addr": "201000", "n": 4}},
            "steps": [{"op": "apbw", "offset": "74", "value": "1"},
                      {"op": "jobs", "wait": False, "jobs": [{"type": "forward", "log_n": 2, "src": "a", "dst": "b"}]}]
            + steps}


def test_utilization_after_status_write():
    generator = gen_case.Generator(utilization_case([{"op": "statwait"}, {"op": "utilization", "min": 85}]), "util")
    generator.generate()
    lines = generator.script().split("\n")
    assert lines[lines.index("utilization 85") - 1] == "statwait 1 400000"
    for steps in ([{"op": "utilization", "min": 85}], [{"op": "statwait"}, {"op": "utilization"}],
                  [{"op": "statwait"}, {"op": "utilization", "min": 101}]):
        with pytest.raises(gen_case.CaseError):
            gen_case.Generator(utilization_case(steps), "util_bad").generate()
