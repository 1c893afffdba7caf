import random

import pytest

import msm_model as mm
from test_msm_interface import REGISTERS

RING_BASE = 0x40000


def make_block():
    return mm.Block(mm.Build.narrow(0x3B, 4, 2, 2))


def queue_jobs(block, rng, count, first_index=0, bad=None, irq=1):
    """Place count jobs at ring entries from first_index on, with job number bad non-canonical."""
    build = block.build
    jobs = []
    for number in range(count):
        index = (first_index + number) % block.ring_size
        base = 0x100000 + 0x10000 * number
        n = rng.randrange(1, 6)
        points = [build.curve.random_point(rng) for _ in range(n)]
        scalars = [rng.randrange(build.scalar_modulus) for _ in range(n)]
        if number == bad:
            scalars[n - 1] = build.scalar_modulus
        build.place_job(block.memory, block.descriptor_address(index), base, points, base + 0x8000, scalars,
                        base + 0xC000, irq=irq)
        jobs.append((index, points, scalars, base + 0xC000))
    return jobs


def configure(block, size):
    assert not block.write(mm.REG_RING_BASE_LO, RING_BASE | 0x3F)
    assert not block.write(mm.REG_RING_BASE_HI, 0)
    assert not block.write(mm.REG_RING_SIZE, size)
    assert block.read(mm.REG_RING_BASE_LO) == (RING_BASE, False)


def test_reset_values():
    block = make_block()
    build = block.build
    for offset, name, _, reset, _ in REGISTERS:
        value, slverr = block.read(int(offset, 16))
        assert not slverr
        if reset == "build":
            assert value == {"CAPS": build.caps(), "FIELD": build.field_register(),
                             "SCALAR": build.scalar_register()}[name]
        else:
            assert value == int(reset, 16), name
    assert not block.irq()


def test_unmapped_offsets():
    block = make_block()
    mapped = {int(row[0], 16) for row in REGISTERS}
    unmapped = [offset for offset in range(0, 0x1000, 4) if offset not in mapped]
    assert len(unmapped) == 1024 - len(mapped)
    for offset in unmapped:
        assert block.read(offset) == (0, True)
        assert block.write(offset, 0xFFFFFFFF)
    assert block.read(mm.REG_ID + 3) == (mm.ID_VALUE, False)


def test_read_only_registers_ignore_writes():
    block = make_block()
    for offset, name, access, _, _ in REGISTERS:
        if access == "RO":
            before = block.read(int(offset, 16))
            assert not block.write(int(offset, 16), 0xFFFFFFFF)
            assert block.read(int(offset, 16)) == before, name


def test_ring_registers_locked_while_enabled():
    block = make_block()
    configure(block, 8)
    assert not block.write(mm.REG_RING_HEAD, 3)
    assert block.read(mm.REG_RING_HEAD)[0] == 3
    assert not block.write(mm.REG_RING_HEAD, 8)
    assert block.read(mm.REG_RING_HEAD)[0] == 3
    block.enable = 1
    block.ring_tail = block.ring_head
    block.write(mm.REG_RING_SIZE, 4)
    block.write(mm.REG_RING_BASE_LO, 0x80)
    block.write(mm.REG_RING_BASE_HI, 1)
    assert block.read(mm.REG_RING_SIZE)[0] == 8 and block.read(mm.REG_RING_BASE_LO)[0] == RING_BASE
    assert block.read(mm.REG_RING_BASE_HI)[0] == 0 and block.read(mm.REG_RING_HEAD)[0] == 3
    block.write(mm.REG_CTRL, 0)
    block.write(mm.REG_RING_SIZE, 4)
    assert [block.read(offset)[0] for offset in (mm.REG_RING_SIZE, mm.REG_RING_HEAD, mm.REG_RING_TAIL)] == [4, 0, 0]


def test_ctrl_abort_and_queue_error_flag():
    block = make_block()
    block.write(mm.REG_CTRL, 1)
    assert block.read(mm.REG_CTRL)[0] == 1
    block.write(mm.REG_CTRL, 2)
    assert block.read(mm.REG_CTRL)[0] == 0
    block.queue_error(0, mm.RESP_SLVERR, 0)
    assert block.read(mm.REG_STATUS)[0] == mm.STATUS_QUEUE_ERROR
    block.write(mm.REG_CTRL, 3)
    assert block.read(mm.REG_CTRL)[0] == 0 and block.read(mm.REG_STATUS)[0] == 0


def test_interrupt_registers():
    block = make_block()
    block.irq_status = 7
    assert not block.irq()
    block.write(mm.REG_IRQ_ENABLE, 0xFFFFFFFC)
    assert block.read(mm.REG_IRQ_ENABLE)[0] == 4 and block.irq()
    block.write(mm.REG_IRQ_STATUS, 4)
    assert block.read(mm.REG_IRQ_STATUS)[0] == 3 and not block.irq()
    block.irq_status = 7
    block.write(mm.REG_IRQ_STATUS, 0xFFFFFFF9)
    assert block.read(mm.REG_IRQ_STATUS)[0] == 6


def test_ring_of_jobs():
    block = make_block()
    build = block.build
    rng = random.Random(3)
    configure(block, 4)
    block.write(mm.REG_IRQ_ENABLE, 7)
    jobs = queue_jobs(block, rng, 3)
    block.write(mm.REG_RING_HEAD, 3)
    assert block.run() == [] and block.read(mm.REG_RING_TAIL)[0] == 0
    block.write(mm.REG_CTRL, 1)
    finished = block.run()
    assert [index for index, _ in finished] == [0, 1, 2]
    for (index, points, scalars, result), (_, outcome) in zip(jobs, finished):
        assert outcome.status == mm.DONE
        address = block.descriptor_address(index)
        assert block.memory.read_bytes(address + 4, 16) == mm.status_bytes(mm.DONE)
        assert build.result_problems(block.memory.read_bytes(result, 192), build.direct(points, scalars)) == []
    assert [block.read(offset)[0] for offset in (mm.REG_RING_TAIL, mm.REG_LAST_STATUS, mm.REG_LAST_INDEX,
                                                 mm.REG_PERF_JOBS, mm.REG_IRQ_STATUS)] == [3, 1, 2, 3, 1]
    total = sum(build.acc_adds(points, scalars) for _, points, scalars, _ in jobs)
    assert block.read(mm.REG_PERF_ACC_ADDS_LO)[0] == total
    assert block.read(mm.REG_PERF_CYCLES_LO)[0] is None

    # wrap past the end of the ring, with a non-canonical job and a bad descriptor
    queue_jobs(block, rng, 2, first_index=3, bad=0, irq=0)
    block.memory.write_bytes(block.descriptor_address(1), mm.descriptor_bytes(0, 0x1000, 0x2000, 0x3000))
    block.write(mm.REG_IRQ_STATUS, 7)
    block.write(mm.REG_RING_HEAD, 2)
    finished = block.run()
    assert [(index, outcome.code) for index, outcome in finished] == [(3, mm.NON_CANONICAL), (0, mm.DONE),
                                                                      (1, mm.BAD_DESC)]
    assert [block.read(offset)[0] for offset in (mm.REG_RING_TAIL, mm.REG_LAST_STATUS, mm.REG_LAST_INDEX,
                                                 mm.REG_PERF_JOBS, mm.REG_IRQ_STATUS)] == [2, 6, 1, 6, 2]
    assert block.read(mm.REG_PERF_ACC_ADDS_LO)[0] is None
    block.write(mm.REG_PERF_CTRL, 1)
    assert block.read(mm.REG_PERF_JOBS)[0] == 0 and block.read(mm.REG_PERF_ACC_ADDS_LO)[0] == 0
    assert block.read(mm.REG_PERF_CYCLES_LO)[0] == 0


def test_queue_errors_keep_status_and_refetch():
    block = make_block()
    rng = random.Random(4)
    configure(block, 8)
    block.write(mm.REG_IRQ_ENABLE, mm.IRQ_QUEUE_ERROR)
    jobs = queue_jobs(block, rng, 3)
    block.write(mm.REG_RING_HEAD, 3)
    block.write(mm.REG_CTRL, 1)
    block.run_next()

    # status write of entry 1 fails after its result was written
    index, address = block.next_job()
    outcome = block.build.evaluate_job(block.memory, address)
    block.queue_error(1, mm.RESP_DECERR, index, outcome)
    assert block.irq() and not block.pending()
    assert block.read(mm.REG_RING_TAIL)[0] == 1 and block.read(mm.REG_PERF_JOBS)[0] == 1
    assert block.read(mm.REG_QERR_INFO)[0] == 1 | 3 << 1 | 1 << 16
    assert block.read(mm.REG_QERR_ADDR_LO)[0] == RING_BASE + 64
    assert block.memory.read_bytes(address + 4, 4) == bytes(4)
    assert block.memory.read_bytes(jobs[1][3], 192) == mm.result_bytes(outcome.result)

    # the job stays in flight, so the ring cannot be configured
    assert block.read(mm.REG_STATUS)[0] == mm.STATUS_BUSY | mm.STATUS_QUEUE_ERROR
    block.write(mm.REG_RING_SIZE, 4)
    assert block.read(mm.REG_RING_SIZE)[0] == 8

    # a changed scalar is not read again, because the kept word is written as it was
    scalars_address = mm.parse_descriptor(block.memory.read_bytes(address, mm.DESC_BYTES))["scalars"]
    block.memory.write_bytes(scalars_address, mm.scalar_bytes(block.build.scalar_modulus))
    block.write(mm.REG_CTRL, 1)
    assert block.read(mm.REG_STATUS)[0] == mm.STATUS_BUSY
    finished = block.run()
    assert [index for index, _ in finished] == [1, 2] and finished[0][1] is outcome
    assert block.memory.read_bytes(address + 4, 4) == outcome.status.to_bytes(4, "little")
    assert block.read(mm.REG_RING_TAIL)[0] == 3 and block.read(mm.REG_STATUS)[0] == 0

    # descriptor fetch of entry 3 fails
    queue_jobs(block, rng, 1, first_index=3)
    block.write(mm.REG_RING_HEAD, 4)
    block.write(mm.REG_CTRL, 1)
    block.queue_error(0, mm.RESP_SLVERR, 3)
    assert block.read(mm.REG_QERR_INFO)[0] == 0 | 2 << 1 | 3 << 16
    assert block.read(mm.REG_STATUS)[0] == mm.STATUS_QUEUE_ERROR and block.read(mm.REG_CTRL)[0] == 0
    block.write(mm.REG_CTRL, 1)
    assert [index for index, _ in block.run()] == [3]


def test_finish_with_bus_error_and_abort():
    block = make_block()
    rng = random.Random(5)
    configure(block, 8)
    queue_jobs(block, rng, 2)
    block.write(mm.REG_RING_HEAD, 2)
    block.write(mm.REG_CTRL, 1)
    result_before = block.memory.read_bytes(0x10C000, 192)

    index, address = block.next_job()
    block.finish_job(index, mm.JobOutcome(mm.status_word(mm.ABORTED)))
    assert block.read(mm.REG_LAST_STATUS)[0] == mm.ABORTED
    assert block.memory.read_bytes(0x10C000, 192) == result_before

    index, address = block.next_job()
    block.finish_job(index, mm.JobOutcome(mm.status_word(mm.AXI_ERROR, 1, mm.RESP_SLVERR)), err_addr=0x11C000)
    assert block.memory.read_bytes(address + 4, 16) == mm.status_bytes(mm.status_word(mm.AXI_ERROR, 1, 2), 0x11C000)
    assert block.read(mm.REG_JERR_INFO)[0] == 1 | 2 << 1 | 1 << 16
    assert block.read(mm.REG_JERR_ADDR_LO)[0] == 0x11C000
    assert block.read(mm.REG_LAST_INDEX)[0] == 1
    assert block.read(mm.REG_IRQ_STATUS)[0] == mm.IRQ_JOB_ERROR


@pytest.mark.parametrize("offset", [mm.REG_RING_BASE_LO, mm.REG_RING_BASE_HI, mm.REG_RING_SIZE])
def test_ring_configuration_written_when_idle(offset):
    block = make_block()
    block.write(offset, 0xFFFFFFFF)
    assert block.read(offset)[0] == {mm.REG_RING_BASE_LO: 0xFFFFFFC0, mm.REG_RING_BASE_HI: 0xFFFFFFFF,
                                     mm.REG_RING_SIZE: 0xFFFF}[offset]
