#!/usr/bin/env python3

import json
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import msm_model as mm  # noqa: E402

# registers
ID = 0x000
CAPS = 0x004
FIELD = 0x008
SCALAR = 0x00C
CTRL = 0x010
STATUS = 0x014
RING_BASE_LO = 0x020
RING_BASE_HI = 0x024
RING_SIZE = 0x028
RING_HEAD = 0x02C
RING_TAIL = 0x030
IRQ_STATUS = 0x040
IRQ_ENABLE = 0x044
LAST_STATUS = 0x048
LAST_INDEX = 0x04C
QERR_INFO = 0x050
QERR_ADDR_LO = 0x054
QERR_ADDR_HI = 0x058
PERF_CYCLES = 0x060
PERF_ADDS = 0x068
PERF_JOBS = 0x070
PERF_CTRL = 0x074
PERF_ACC_CYCLES = 0x078
PERF_STALLS = (0x080, 0x088, 0x090, 0x098, 0x0A0)
PERF_ACC_ADDS = 0x0A8
JERR_INFO = 0x0B0
JERR_ADDR_LO = 0x0B4
JERR_ADDR_HI = 0x0B8
PERF_RETRIES = 0x0C0
ID_VALUE = 0x424E4D01

# every mapped offset, with its reset value filled in per build
COUNTERS = (PERF_CYCLES, PERF_ADDS, PERF_ACC_CYCLES) + PERF_STALLS + (PERF_ACC_ADDS, PERF_RETRIES)
MAPPED = sorted({ID, CAPS, FIELD, SCALAR, CTRL, STATUS, RING_BASE_LO, RING_BASE_HI, RING_SIZE,
                 RING_HEAD, RING_TAIL, IRQ_STATUS, IRQ_ENABLE, LAST_STATUS, LAST_INDEX, QERR_INFO,
                 QERR_ADDR_LO, QERR_ADDR_HI, PERF_JOBS, PERF_CTRL, JERR_INFO, JERR_ADDR_LO,
                 JERR_ADDR_HI} | {c for c in COUNTERS} | {c + 4 for c in COUNTERS})

# outcomes
DONE = 1
NON_CANONICAL = 3
AXI_ERROR = 4
ABORTED = 5
BAD_DESC = 6
OUTCOMES = {"DONE": DONE, "NON_CANONICAL": NON_CANONICAL, "AXI_ERROR": AXI_ERROR,
            "ABORTED": ABORTED, "BAD_DESC": BAD_DESC}
SLVERR = 2

# interrupt bits
JOB_DONE = 1
JOB_ERROR = 2
QUEUE_ERROR = 4

BEAT = 64
DESC_BYTES = 64
POINT_BYTES = 128
SCALAR_BYTES = 32
RESULT_BYTES = 192
FULL_BEAT = (1 << 512) - 1
ERR_ADDR_FIELD = ((1 << 64) - 1) << 64
STATUS_CODE_FIELD = 0x7F << 32
INFINITY_BIT = 384

# first address of the job data, above every ring
DATA_BASE = 0x1000000
AREA_ALIGN = 0x1000

# CI builds on the test curve at FIELD_W 64, and the default build
CURVES = {"test": mm.TEST_CURVE, "bls12_381": mm.BLS12_381}
INFINITY = (0, 0, 1)

# jobs up to this size are also checked against the model's direct sum
DIRECT_CHECK_N = 64


class CaseError(Exception):
    pass


def hexnum(value):
    if isinstance(value, int):
        return value
    return int(str(value), 16)


def beat_hex(value):
    return "%0128x" % value


def beats_of(data):
    if len(data) % BEAT:
        raise CaseError("data of %d bytes is not whole beats" % len(data))
    return [int.from_bytes(data[i : i + BEAT], "little") for i in range(0, len(data), BEAT)]


def align_up(value, align):
    return (value + align - 1) // align * align


class Job:
    def __init__(self, spec):
        self.spec = spec
        self.n = 0
        self.points = []
        self.scalars = []
        self.desc = b""
        self.index = 0
        self.desc_addr = 0
        self.points_addr = 0
        self.scalars_addr = 0
        self.result_addr = 0
        self.irq = 0
        self.code = DONE
        self.status = DONE
        self.err_index = 0
        self.expected = None
        self.accumulations = 0
        self.error_rule = None
        self.error_skip = 0
        self.result_defined = True
        self.sentinel = []
        self.expect_file = ""


class Generator:
    """Script of one case of the MSM engine's top level.

    A case is a JSON object:

      build        field_w, curve ("test" or "bls12_381"), scalar_modulus (hex, default the
                   curve's group order), window_bits, windows_per_pass, reduce_segments
      seed         seed of the points, scalars and garbage
      config       memory behaviour [rd_latency, wr_latency, stall_pct, reorder, seed]
      ring         {"base": hex, "size": n}, programmed before the first step
      data_base    first address of the jobs' data (hex, default 1000000)
      irq_enable   initial IRQ_ENABLE (default 7)
      enable       set CTRL.ENABLE before the first step (default true)
      wait_cycles  time-out of every wait (default 2000000)
      max_cycles   cycle watchdog of the run, read by dv/run_top.py
      steps        list of objects with key "op":
        jobs       {"jobs": [job, ...], "wait": true}: write the jobs' data and descriptors,
                   then RING_HEAD, and when waiting, wait for their status writes and check
                   descriptors, results, registers and the interrupt
        wait       wait for the queued jobs and check them
        abort      {"when": "fetch" | "read" | "points" | "lastread" | "accumulated" |
                   "result" | "status", "chunk": n, "pass": n, "idle": cycles,
                   "codes": [outcome, ...], "scalar_reads": [min, max], "acc_passes": n,
                   "acc_moving": bool}: write CTRL.ABORT at that moment of the job in
                   flight, wait for its status write and check it. "lastread" is the last
                   point read of pass "pass", and "status" meets the status write
                   outstanding, which keeps DONE. "scalar_reads" bounds the reads of the
                   first scalar beat, so the passes that started, and "acc_passes" says that
                   every accumulation of that many passes, and none after them, was issued.
                   "acc_moving" checks just before the abort whether PERF_ACC_CYCLES still
                   counts, so whether the pass is still accumulating or draining
        abortqueued CTRL.ABORT with the block disabled and a job queued, then enable and
                   finish it
        reset      {"when": as abort, "cycles": n}: reset at that moment, check every register
                   from the first cycle after reset, program the ring again
        resetwrite {"offset": hex, "value": hex, "cycles": n, "job": job}: an APB write held
                   through a reset, and a job queued in the first cycles after it
        abortidle  CTRL.ABORT with no job in flight
        registers  check every register against its expected value
        regwrites  the write rules of every register
        unmapped   {"offsets": [hex, ...]}: each ends with PSLVERR, reads zero, writes nothing
        ringrules  the write rules of the ring registers while enabled and while busy
        enable     {"value": 0 | 1}
        qerr       {"kind": "fetch" | "status", "resp": 2 | 3, "job": job, "next": job,
                   "abort": abort}: a queue error on that job's descriptor fetch or status
                   write, with "next" queued behind it and left unfetched, then re-enable and
                   finish both. A failed status write keeps the job's outcome, which is
                   written again without running the job. "abort" takes the keys of the
                   abort step and aborts the job at that moment, before its status write,
                   and "abort_kept" writes CTRL.ABORT while the word is kept
        stopsweep  {"offsets": [first, last], "abort": bool, "job": job, "next": job}: for
                   each offset, queue two jobs and clear CTRL.ENABLE, or write CTRL.ABORT,
                   that many cycles after the first job's status write is accepted, then
                   re-enable and finish both. One offset meets the second job's fetch as it
                   is decided, and the testbench checks the fetch's cycle on AR
        irqclear   {"bits": n}: write IRQ_STATUS and check the interrupt
        irqenable  {"value": n}
        perfclear  write PERF_CTRL.CLEAR and check every counter reads zero
        perf       check PERF_ACC_ADDS, PERF_ADDS, PERF_JOBS and the cycle counters, show them
        stallcheck {"min": n}: compare the stall counters with the testbench's counts
        readpeak   {"min": n}: at least n distinct read IDs were outstanding at once since the
                   last head write
        config     {"args": [...]}
        idle       {"cycles": n}

    A job is {"n", "scalars", "points", "set_scalars": [[i, value]], "set_points": [[i, value]],
    "noncanon": [[i, kind]], "desc": {field: value}, "error": {"on": "points" | "scalars" |
    "result", "item": i, "resp": 2 | 3, "skip": n}, "points_page_offset": hex,
    "scalars_page_offset": hex, "irq": 0 | 1, "expect": outcome}. An error rule answers OKAY to
    the first "skip" bursts that touch the item, so a later pass meets it. A page offset places
    the array that far into its 4 KiB page, so that chunks cross the page boundary. Scalars are
    "random", "zero", "one", "max" (SCALAR_MODULUS - 1), "equal", "binary", "digits" (window
    digits of 2^(c-1), 2^(c-1) + 1, 2^c - 1 and 0), "carry" (the largest carry into the top
    window), or a list of values. Points are "random", "same", "infinity", "some_infinity" or
    "pairs" (P and -P with equal scalars). A set value is a scalar name or hex number, or a
    point "inf", "neg:j" or "copy:j". Expected values come from the model; "expect" is a check of the case
    itself and stops generation when the model disagrees.
    """

    def __init__(self, case, name, out):
        self.case = case
        self.name = name
        self.out = out
        build = case["build"]
        self.field_w = build.get("field_w", 384)
        self.curve_name = build.get("curve", "bls12_381")
        curve = CURVES[self.curve_name]
        self.window_bits = build.get("window_bits", 10)
        self.windows_per_pass = build.get("windows_per_pass", 4)
        self.reduce_segments = build.get("reduce_segments", 16)
        self.modulus = curve["q"]
        self.curve_b = curve["b"]
        if "scalar_modulus" in build:
            self.scalar_modulus = hexnum(build["scalar_modulus"])
        elif "r" in curve:
            self.scalar_modulus = curve["r"]
        else:
            raise CaseError("the test curve needs a scalar_modulus")
        self.model = mm.Build(self.field_w, self.modulus, self.curve_b, self.scalar_modulus,
                              self.window_bits, self.windows_per_pass, self.reduce_segments)
        self.curve = self.model.curve
        self.scalar_bits = self.model.B
        self.windows = self.model.W
        self.rng = random.Random(case.get("seed", 1))
        self.wait_cycles = case.get("wait_cycles", 2000000)
        self.lines = []
        self.files = 0
        self.next_area = hexnum(case.get("data_base", DATA_BASE))

        # block state as the specification gives it
        self.ring_base = 0
        self.ring_size = 0
        self.head = 0
        self.tail = 0
        self.enable = 0
        self.queue_error = 0
        self.irq_status = 0
        self.irq_enable = 0
        self.last_status = 0
        self.last_index = 0
        self.jobs_done = 0
        self.qerr = (0, 0)
        self.jerr = (0, 0)
        self.status_writes = 0
        self.kept = 0
        self.queued = []
        self.acc_exact = True
        self.acc_adds = 0
        self.jobs_since_clear = 0

    # output

    def emit(self, *tokens):
        self.lines.append(" ".join(str(t) for t in tokens))

    def comment(self, text):
        self.lines.append("# " + text)

    def apbw(self, offset, value):
        self.emit("apbw", "%x" % offset, "%x" % value)

    def apbr(self, offset, expect, mask=0xFFFFFFFF):
        self.emit("apbr", "%x" % offset, "%x" % (expect & 0xFFFFFFFF), "%x" % mask)

    def write_file(self, stem, values, digits):
        self.files += 1
        name = "%s_%d.hex" % (stem, self.files)
        text = "".join("%0*x\n" % (digits, value) for value in values)
        (self.out / name).write_text(text)
        return name

    # build constants

    def reset_values(self):
        values = {offset: 0 for offset in MAPPED}
        values[ID] = mm.ID_VALUE
        values[CAPS] = self.model.caps()
        values[FIELD] = self.model.field_register()
        values[SCALAR] = self.model.scalar_register()
        return values

    def register_values(self):
        values = self.reset_values()
        values[CTRL] = self.enable
        values[STATUS] = self.queue_error << 1 | self.kept
        values[RING_BASE_LO] = self.ring_base & 0xFFFFFFC0
        values[RING_BASE_HI] = self.ring_base >> 32
        values[RING_SIZE] = self.ring_size
        values[RING_HEAD] = self.head
        values[RING_TAIL] = self.tail
        values[IRQ_STATUS] = self.irq_status
        values[IRQ_ENABLE] = self.irq_enable
        values[LAST_STATUS] = self.last_status
        values[LAST_INDEX] = self.last_index
        values[IRQ_STATUS] = self.irq_status
        values[QERR_INFO] = self.qerr[0]
        values[QERR_ADDR_LO] = self.qerr[1] & 0xFFFFFFFF
        values[QERR_ADDR_HI] = self.qerr[1] >> 32
        # the failing burst of an AXI_ERROR job is checked against the memory's log
        values[JERR_INFO] = self.jerr[0]
        values[JERR_ADDR_LO] = None if self.jerr[1] is None else self.jerr[1] & 0xFFFFFFFF
        values[JERR_ADDR_HI] = None if self.jerr[1] is None else self.jerr[1] >> 32
        values[PERF_JOBS] = self.jobs_done
        return values

    def check_registers(self, counters=False):
        """Every register whose value the case knows. Counters other than PERF_JOBS are left to
        the perf step unless asked for, as after a reset."""
        values = self.register_values()
        for offset in MAPPED:
            if offset in COUNTERS or offset - 4 in COUNTERS:
                if counters:
                    self.apbr(offset, 0)
                continue
            if values[offset] is not None:
                self.apbr(offset, values[offset])

    def check_interrupt(self):
        if self.irq_status is None:
            return
        self.apbr(IRQ_STATUS, self.irq_status)
        self.emit("irq", 1 if self.irq_status & self.irq_enable else 0, 0)

    # memory areas, each 4 KiB aligned with a free page after it

    def area(self, size):
        addr = self.next_area
        self.next_area = align_up(addr + size, AREA_ALIGN) + AREA_ALIGN
        return addr

    # values

    def scalar_named(self, name):
        r = self.scalar_modulus
        named = {"zero": 0, "one": 1, "max": r - 1}
        if name in named:
            return named[name]
        return hexnum(name)

    def digit_scalar(self, digits):
        """The scalar whose windows hold the given unsigned values, below the modulus."""
        c = self.window_bits
        value = 0
        for w, digit in enumerate(digits):
            value |= digit << (c * w)
        return value

    def scalars_for(self, spec, n):
        r = self.scalar_modulus
        c = self.window_bits
        rng = self.rng
        if isinstance(spec, list):
            return [self.scalar_named(spec[i % len(spec)]) for i in range(n)]
        if spec == "random":
            return [rng.randrange(r) for _ in range(n)]
        if spec in ("zero", "one", "max"):
            return [self.scalar_named(spec)] * n
        if spec == "equal":
            return [rng.randrange(1, r)] * n
        if spec == "binary":
            return [rng.randrange(2) for _ in range(n)]
        if spec == "digits":
            # window values at the edges of the recoding: 2^(c-1) stays, 2^(c-1) + 1 and 2^c - 1
            # carry, and 0 takes a carry in
            edges = [1 << (c - 1), (1 << (c - 1)) + 1, (1 << c) - 1, 0, (1 << (c - 1)) - 1]
            values = []
            while len(values) < n:
                digits = [rng.choice(edges) for _ in range(self.windows)]
                value = self.digit_scalar(digits) % (1 << self.scalar_bits)
                if value < r:
                    values.append(value)
            return values
        if spec == "carry":
            # every window of the largest scalars carries, up to the top window
            values = []
            top = r - 1
            candidates = [top, top - 1, top - (1 << (c - 1)), (1 << (self.scalar_bits - 1)) - 1,
                          self.digit_scalar([(1 << c) - 1] * self.windows) % r]
            while len(values) < n:
                values.append(candidates[len(values) % len(candidates)] % r)
            return values
        raise CaseError("unknown scalars %s" % spec)

    def negate(self, point):
        x, y, inf = point
        return (x, -y % self.modulus, inf)

    def points_for(self, spec, n):
        """Points as memory-format triples (x, y, inf) in Montgomery form."""
        curve = self.curve
        rng = self.rng
        if spec == "random":
            return [curve.random_point(rng) for _ in range(n)]
        if spec == "same":
            return [curve.random_point(rng)] * n
        if spec == "infinity":
            return [INFINITY] * n
        if spec == "some_infinity":
            return [INFINITY if rng.randrange(4) == 0 else curve.random_point(rng) for _ in range(n)]
        if spec == "pairs":
            points = []
            while len(points) < n:
                point = curve.random_point(rng)
                points += [point, self.negate(point)]
            return points[:n]
        raise CaseError("unknown points %s" % spec)

    def point_named(self, spec, points):
        if spec == "inf":
            return INFINITY
        kind, _, index = spec.partition(":")
        if kind == "neg":
            return self.negate(points[int(index)])
        if kind == "copy":
            return points[int(index)]
        raise CaseError("unknown point %s" % spec)

    # jobs

    def make_job(self, spec):
        job = Job(spec)
        n = spec.get("n", 16)
        job.n = n
        job.irq = spec.get("irq", 1)
        desc_spec = spec.get("desc", {})
        count = n if 1 <= n <= 1 << 16 else 0

        job.points = self.points_for(spec.get("points", "random"), count)
        job.scalars = self.scalars_for(spec.get("scalars", "random"), count)
        if spec.get("points") == "pairs" and spec.get("scalars", "random") == "random":
            for i in range(1, count, 2):
                job.scalars[i] = job.scalars[i - 1]
        for index, value in spec.get("set_scalars", []):
            job.scalars[index] = self.scalar_named(value)
        for index, value in spec.get("set_points", []):
            job.points[index] = self.point_named(value, job.points)

        # memory image, with garbage in the unused half of the last scalar beat
        point_data = b"".join(mm.point_bytes(*p) for p in job.points)
        scalar_data = b"".join(mm.scalar_bytes(s) for s in job.scalars)
        point_beats = beats_of(point_data) if count else []
        scalar_beats = beats_of(scalar_data + bytes(-len(scalar_data) % BEAT)) if count else []
        if count % 2:
            scalar_beats[-1] |= self.rng.getrandbits(256) << 256 | 1 << 511
        for index, kind in spec.get("noncanon", []):
            self.corrupt(point_beats, scalar_beats, index, kind)

        points_page = hexnum(spec.get("points_page_offset", 0))
        scalars_page = hexnum(spec.get("scalars_page_offset", 0))
        if points_page % POINT_BYTES or scalars_page % BEAT or max(points_page, scalars_page) >= AREA_ALIGN:
            raise CaseError("page offsets must keep the point and scalar alignment within a page")
        job.points_addr = self.area(points_page + max(len(point_beats), 1) * BEAT + BEAT) + points_page
        job.scalars_addr = self.area(scalars_page + max(len(scalar_beats), 1) * BEAT + BEAT) + scalars_page
        job.result_addr = self.area(RESULT_BYTES)
        points_field = job.points_addr + desc_spec.get("points_offset", 0)
        scalars_field = job.scalars_addr + desc_spec.get("scalars_offset", 0)
        result_field = job.result_addr + desc_spec.get("result_offset", 0)
        job.result_addr = result_field & ~(BEAT - 1)

        if point_beats:
            self.emit("load", "%x" % job.points_addr, self.write_file("points", point_beats, 128))
            self.emit("load", "%x" % job.scalars_addr, self.write_file("scalars", scalar_beats, 128))
        job.point_beats = point_beats
        job.scalar_beats = scalar_beats
        job.sentinel = [self.rng.getrandbits(512) for _ in range(RESULT_BYTES // BEAT)]
        for i, value in enumerate(job.sentinel):
            self.emit("mem", "%x" % (job.result_addr + BEAT * i), beat_hex(value))

        # reserved CTRL bits are given as they sit in the word
        job.desc = mm.descriptor_bytes(
            n=desc_spec.get("n", n), points=points_field, scalars=scalars_field,
            result=result_field, irq=job.irq, opcode=desc_spec.get("opcode", mm.OPCODE_MSM),
            ctrl_reserved=hexnum(desc_spec.get("ctrl_reserved", 0)) >> 9,
            reserved=bytes.fromhex(desc_spec.get("reserved", "00" * 16)))
        self.expect(job)
        return job

    def corrupt(self, point_beats, scalar_beats, index, kind):
        """A non-canonical item in the memory image, as the memory formats define them."""
        field_mask = (1 << self.field_w) - 1
        beat0 = 2 * index
        beat1 = 2 * index + 1
        half = 256 * (index % 2)
        scalar_mask = ((1 << 256) - 1) << half
        if kind == "scalar_modulus":
            scalar_beats[index // 2] = scalar_beats[index // 2] & ~scalar_mask | self.scalar_modulus << half
        elif kind == "scalar_max":
            scalar_beats[index // 2] |= scalar_mask
        elif kind == "x_modulus":
            point_beats[beat0] = point_beats[beat0] & ~field_mask | self.modulus
        elif kind == "y_max":
            point_beats[beat1] |= field_mask
        elif kind == "x_above_field":
            if self.field_w == 384:
                raise CaseError("no bit between FIELD_W and the infinity flag at FIELD_W 384")
            point_beats[beat0] |= 1 << self.field_w
        elif kind == "beat0_top":
            point_beats[beat0] |= 1 << 511
        elif kind == "beat0_above_flag":
            point_beats[beat0] |= 1 << (INFINITY_BIT + 1)
        elif kind == "y_above_field":
            point_beats[beat1] |= 1 << 400
        elif kind == "infinity_x":
            point_beats[beat0] |= 1 << INFINITY_BIT | 1
        elif kind == "infinity_y":
            point_beats[beat0] |= 1 << INFINITY_BIT
            point_beats[beat1] |= 5
        else:
            raise CaseError("unknown non-canonical kind %s" % kind)

    def raw_items(self, job):
        """Each item as its memory bytes, for the model's canonical checks."""
        points = []
        scalars = []
        for i in range(len(job.points)):
            data = b"".join(job.point_beats[2 * i + k].to_bytes(BEAT, "little") for k in range(2))
            points.append(data)
            beat = job.scalar_beats[i // 2].to_bytes(BEAT, "little")
            scalars.append(beat[32 * (i % 2) : 32 * (i % 2) + 32])
        return points, scalars

    def expect(self, job):
        spec = job.spec
        error = spec.get("error")
        points, scalars = self.raw_items(job)
        job.status, job.err_index = self.model.job_status(job.desc, points, scalars)
        job.code = job.status & 0xF
        if job.code == DONE and error:
            job.code = AXI_ERROR
        if job.code == DONE:
            job.expected = self.model.msm(job.points, job.scalars)
            if job.n <= DIRECT_CHECK_N and not self.curve.eq(job.expected, self.model.direct(job.points, job.scalars)):
                raise CaseError("the model's bucket sum and direct sum differ")
            job.accumulations = self.model.acc_adds(job.points, job.scalars)
            job.expect_file = self.write_file("expect", list(job.expected), 96)
        if error:
            if error["on"] == "result":
                lo, size, write = job.result_addr, RESULT_BYTES, True
                job.result_defined = False
            elif error["on"] == "points":
                lo, size, write = job.points_addr + POINT_BYTES * error["item"], POINT_BYTES, False
            else:
                lo, size, write = job.scalars_addr + SCALAR_BYTES * error["item"], SCALAR_BYTES, False
            job.error_rule = (lo, lo + size - 1, "w" if write else "r", error["resp"])
            job.error_skip = error.get("skip", 0)
            if job.code == AXI_ERROR:
                job.status = mm.status_word(AXI_ERROR, channel=int(write), resp=error["resp"])
        if "expect" in spec and OUTCOMES[spec["expect"]] != job.code:
            raise CaseError("job expects %s, the model gives code %d" % (spec["expect"], job.code))

    def place(self, job):
        if self.ring_size == 0:
            raise CaseError("no ring programmed")
        job.index = self.head
        job.desc_addr = self.ring_base + DESC_BYTES * job.index
        self.emit("mem", "%x" % job.desc_addr, beat_hex(int.from_bytes(job.desc, "little")))
        self.head = (self.head + 1) % self.ring_size
        if self.head == self.tail:
            raise CaseError("more jobs than the ring holds")

    def arm(self, job):
        """Guards and error rules of a job before it is queued."""
        if job.error_rule:
            lo, hi, kind, resp = job.error_rule
            self.emit("errlog")
            self.emit("err", "%x" % lo, "%x" % hi, kind, resp, job.error_skip)
        if job.code != DONE and job.result_defined:
            self.emit("guard", "w", "%x" % job.result_addr, "%x" % (job.result_addr + RESULT_BYTES - 1))
        if job.code == BAD_DESC:
            for addr in (job.points_addr, job.scalars_addr):
                self.emit("guard", "r", "%x" % addr, "%x" % (addr + AREA_ALIGN - 1))
        elif job.n >= 1 and job.point_beats:
            # the beats after the last item are never read
            for addr, beats in ((job.points_addr, len(job.point_beats)),
                                (job.scalars_addr, len(job.scalar_beats))):
                end = addr + BEAT * beats
                self.emit("guard", "r", "%x" % end, "%x" % (end + BEAT - 1))

    def queue(self, jobs):
        for job in jobs:
            self.place(job)
            self.arm(job)
        self.emit("arclear")
        self.apbw(RING_HEAD, self.head)
        self.queued += jobs

    # completion of jobs, in ring order

    def complete(self, job, code=None, status=None):
        status = job.status if status is None else status
        code = job.code if code is None else code
        self.tail = (job.index + 1) % self.ring_size
        self.last_status = status
        self.last_index = job.index
        self.jobs_done += 1
        self.jobs_since_clear += 1
        self.status_writes += 1
        if code == DONE:
            if job.irq:
                self.irq_status |= JOB_DONE
            self.acc_adds += job.accumulations
        else:
            self.irq_status |= JOB_ERROR
            self.acc_exact = False
        if code == AXI_ERROR:
            lo, hi, kind, resp = job.error_rule
            self.jerr = (job.index << 16 | resp << 1 | (kind == "w"), None)

    def check_job(self, job, codes=None):
        """Descriptor, result and error records of a finished job."""
        desc = int.from_bytes(job.desc, "little")
        self.comment("job at ring index %d" % job.index)
        if codes:
            first, second = (desc | mm.status_word(c) << 32 for c in codes)
            self.emit("checkany", "%x" % job.desc_addr, beat_hex(FULL_BEAT), beat_hex(first), beat_hex(second))
            self.emit("pointif", "%x" % job.desc_addr, "%x" % mm.status_word(DONE),
                      "%x" % job.result_addr, job.expect_file)
            return
        expected = desc | job.status << 32 | job.err_index << 128
        if job.code == AXI_ERROR:
            self.emit("check", "%x" % job.desc_addr, beat_hex(expected), beat_hex(FULL_BEAT & ~ERR_ADDR_FIELD & ~STATUS_CODE_FIELD))
            self.emit("errfirst", "%x" % job.desc_addr, job.index)
            self.emit("errclear")
        else:
            self.emit("check", "%x" % job.desc_addr, beat_hex(expected), beat_hex(FULL_BEAT))
        if job.code == DONE:
            self.emit("point", "%x" % job.result_addr, job.expect_file)
            self.check_splits(job)
        elif job.result_defined:
            for i, value in enumerate(job.sentinel):
                self.emit("check", "%x" % (job.result_addr + BEAT * i), beat_hex(value), beat_hex(FULL_BEAT))

    def check_splits(self, job):
        """A chunk that crosses a 4 KiB boundary is read as exactly two bursts a pass, so two
        bursts a pass touch the beats on either side of the first such boundary."""
        if "points_page_offset" not in job.spec and "scalars_page_offset" not in job.spec:
            return
        passes = -(-self.windows // self.windows_per_pass)
        for addr, beats, chunk in ((job.points_addr, len(job.point_beats), 16 * POINT_BYTES),
                                   (job.scalars_addr, len(job.scalar_beats), 16 * SCALAR_BYTES)):
            boundary = align_up(addr + 1, AREA_ALIGN)
            while boundary < addr + BEAT * beats:
                if (boundary - addr) % chunk:
                    self.emit("arcount", "%x" % (boundary - BEAT), "%x" % (boundary + BEAT - 1),
                              2 * passes, 2 * passes)
                    break
                boundary += AREA_ALIGN

    def wait_all(self, check=True):
        jobs = self.queued
        self.queued = []
        for job in jobs:
            self.complete(job)
        self.emit("statwait", self.status_writes, self.wait_cycles)
        self.emit("poll", "%x" % STATUS, 0, 1, 1000)
        self.emit("idle", 4)
        self.emit("unguard")
        if not check:
            return
        for job in jobs:
            self.check_job(job)
        self.check_after_jobs(jobs)

    def check_after_jobs(self, jobs):
        values = self.register_values()
        for offset in (STATUS, RING_HEAD, RING_TAIL, LAST_STATUS, LAST_INDEX, PERF_JOBS, JERR_INFO):
            if values[offset] is not None:
                self.apbr(offset, values[offset])
        self.check_interrupt()

    # steps

    def step_jobs(self, step):
        jobs = [self.make_job(spec) for spec in step["jobs"]]
        self.queue(jobs)
        if step.get("wait", True):
            self.wait_all()

    def when(self, step, job):
        """Wait for a moment of the job in flight."""
        moment = step["when"]
        wait = self.wait_cycles
        passes = -(-self.windows // self.windows_per_pass)
        if moment == "fetch":
            self.emit("watch", "r", "%x" % job.desc_addr, "%x" % (job.desc_addr + BEAT - 1))
            self.emit("waitacc", 1, wait)
        elif moment == "read":
            self.emit("watch", "r", "%x" % job.scalars_addr, "%x" % (job.scalars_addr + BEAT - 1))
            self.emit("waitacc", 1, wait)
        elif moment == "points":
            chunk = step.get("chunk", 1)
            addr = job.points_addr + 16 * POINT_BYTES * chunk
            self.emit("watch", "r", "%x" % addr, "%x" % (addr + POINT_BYTES - 1))
            self.emit("waitacc", step.get("pass", 1), wait)
        elif moment == "lastread":
            addr = job.points_addr + POINT_BYTES * (job.n - 1)
            self.emit("watch", "r", "%x" % addr, "%x" % (addr + POINT_BYTES - 1))
            self.emit("waitacc", step.get("pass", 1), wait)
        elif moment == "status":
            self.emit("watch", "w", "%x" % job.desc_addr, "%x" % (job.desc_addr + BEAT - 1))
            self.emit("waitacc", 1, wait)
        elif moment == "accumulated":
            addr = job.points_addr + POINT_BYTES * (job.n - 1)
            self.emit("watch", "r", "%x" % addr, "%x" % (addr + POINT_BYTES - 1))
            self.emit("waitacc", passes, wait)
        elif moment == "result":
            self.emit("watch", "w", "%x" % job.result_addr, "%x" % (job.result_addr + RESULT_BYTES - 1))
            self.emit("waitacc", 1, wait)
        else:
            raise CaseError("unknown moment %s" % moment)
        if step.get("idle"):
            self.emit("idle", step["idle"])

    def step_abort(self, step):
        """CTRL.ABORT at a moment of the one job in flight. An abort that can meet the result
        write takes "codes", the outcomes the job may end with."""
        if len(self.queued) != 1:
            raise CaseError("an abort step needs exactly one queued job")
        job = self.queued.pop()
        moment = step["when"]
        codes = [OUTCOMES[c] for c in step.get("codes", ["ABORTED"])]
        if job.code != DONE:
            raise CaseError("an aborted job must be one that would complete with DONE")
        if moment == "status":
            # the status write is already under way, so the job keeps DONE
            codes = [DONE]
            self.emit("delay", "%x" % job.desc_addr, "%x" % (job.desc_addr + BEAT - 1), "w", 400)
        elif moment == "result":
            # hold the result write's response so that the abort meets it outstanding
            self.emit("delay", "%x" % job.result_addr, "%x" % (job.result_addr + RESULT_BYTES - 1), "w", 400)
        if moment == "result" or len(codes) > 1:
            job.result_defined = False
        elif codes != [DONE]:
            self.emit("guard", "w", "%x" % job.result_addr, "%x" % (job.result_addr + RESULT_BYTES - 1))
        self.when(step, job)
        if "acc_moving" in step:
            # PERF_ACC_CYCLES runs from the start of a pass to the end of its drain
            self.emit("moving", "%x" % PERF_ACC_CYCLES, int(step["acc_moving"]), 8)
        self.emit("cycles", "abort")
        self.apbw(CTRL, 2)
        self.enable = 0
        self.apbr(CTRL, 0)
        exact = self.acc_exact
        self.complete(job, code=codes[0], status=mm.status_word(codes[0]))
        self.emit("statwait", self.status_writes, self.wait_cycles)
        self.emit("poll", "%x" % STATUS, 0, 1, 1000)
        self.emit("idle", 4)
        self.emit("delayclear")
        self.emit("unguard")
        if moment == "status":
            self.emit("idle", 200)
            self.emit("statcount", self.status_writes)
        if "scalar_reads" in step:
            low, high = step["scalar_reads"]
            self.emit("arcount", "%x" % job.scalars_addr, "%x" % (job.scalars_addr + BEAT - 1), low, high)
        if moment == "accumulated" and codes == [ABORTED]:
            # every accumulation of the job was issued before the abort
            self.acc_exact = exact
            self.acc_adds += job.accumulations
        elif "acc_passes" in step:
            self.acc_exact = exact
            self.acc_adds += self.pass_accumulations(job, step["acc_passes"])
        elif codes != [DONE]:
            self.acc_exact = False
        if len(codes) > 1:
            self.check_job(job, codes)
            self.last_status = None
            self.irq_status = None
            self.apbw(IRQ_STATUS, JOB_DONE | JOB_ERROR)
            self.irq_status = 0
            self.check_after_jobs([job])
        else:
            job.code = codes[0]
            job.status = mm.status_word(codes[0])
            job.err_index = 0
            self.check_job(job)
            self.check_after_jobs([job])

    def pass_accumulations(self, job, passes):
        """Accumulations of the windows of the first passes, for finite points."""
        windows = passes * self.windows_per_pass
        count = 0
        for (x, y, inf), scalar in zip(job.points, job.scalars):
            if not inf:
                count += sum(1 for digit in self.model.recode(scalar)[:windows] if digit)
        return count

    def step_abortqueued(self, step):
        """CTRL.ABORT while a job waits in the ring with the block disabled. Nothing is fetched,
        and the job runs once the block is enabled again."""
        if self.queued:
            raise CaseError("abortqueued needs every job finished")
        self.set_enable(0)
        job = self.make_job(step.get("job", {"n": 16}))
        self.place(job)
        self.emit("guard", "r", "%x" % job.desc_addr, "%x" % (job.desc_addr + BEAT - 1))
        self.apbw(RING_HEAD, self.head)
        self.emit("idle", 50)
        self.emit("cycles", "abort")
        self.apbw(CTRL, 2)
        self.emit("idle", 200)
        self.emit("statcount", self.status_writes)
        self.check_registers()
        self.emit("unguard")
        self.arm(job)
        self.queued.append(job)
        self.set_enable(1)
        self.wait_all()

    def step_reset(self, step):
        job = self.queued[0] if self.queued else None
        if job:
            self.when(step, job)
        self.emit("reset", step.get("cycles", 4))
        self.comment("every register from the first cycle after reset")
        self.forget_state()
        self.check_registers(counters=True)
        self.emit("unguard")
        self.emit("errclear")
        self.emit("delayclear")
        if job and job.result_defined and step["when"] != "result":
            for i, value in enumerate(job.sentinel):
                self.emit("check", "%x" % (job.result_addr + BEAT * i), beat_hex(value), beat_hex(FULL_BEAT))
        self.program_ring(self.case["ring"])
        self.set_irq_enable(self.case.get("irq_enable", 7))
        self.set_enable(1)

    def forget_state(self):
        """Registers and bookkeeping after a reset."""
        self.queued = []
        self.ring_base = self.ring_size = self.head = self.tail = 0
        self.enable = self.queue_error = self.irq_status = self.irq_enable = 0
        self.last_status = self.last_index = self.jobs_done = 0
        self.qerr = (0, 0)
        self.jerr = (0, 0)
        self.status_writes = 0
        self.acc_exact = True
        self.acc_adds = 0
        self.jobs_since_clear = 0

    def step_resetwrite(self, step):
        """A write held through reset. With a job, the ring is programmed and the job queued from
        the first cycle after reset, and the registers are checked after it."""
        self.emit("resetwrite", "%x" % hexnum(step["offset"]), "%x" % hexnum(step["value"]), step.get("cycles", 4))
        self.forget_state()
        if "job" in step:
            self.program_ring(self.case["ring"])
            self.set_enable(1)
            self.queue([self.make_job(step["job"])])
            self.set_irq_enable(self.case.get("irq_enable", 7))
            self.wait_all()
            self.check_registers()
        else:
            self.check_registers(counters=True)
            self.program_ring(self.case["ring"])
            self.set_irq_enable(self.case.get("irq_enable", 7))
            self.set_enable(1)

    def step_abortidle(self, step):
        """CTRL.ABORT with no job in flight only clears CTRL.ENABLE."""
        if self.queued:
            raise CaseError("abortidle needs every job finished")
        self.apbw(CTRL, 2)
        self.enable = 0
        self.emit("idle", 200)
        self.emit("statcount", self.status_writes)
        self.check_registers()

    def program_ring(self, ring):
        base = hexnum(ring["base"])
        size = ring["size"]
        self.emit("ring", "%x" % base, size)
        self.apbw(RING_BASE_LO, base & 0xFFFFFFFF)
        self.apbw(RING_BASE_HI, base >> 32)
        self.apbw(RING_SIZE, size)
        self.ring_base = base
        self.ring_size = size
        self.head = self.tail = 0

    def set_enable(self, value):
        self.apbw(CTRL, value)
        self.enable = value & 1
        if value & 1:
            self.queue_error = 0

    def set_irq_enable(self, value):
        self.apbw(IRQ_ENABLE, value)
        self.irq_enable = value & 7

    def step_registers(self, step):
        self.check_registers(counters=step.get("counters", False))

    def step_regwrites(self, step):
        """Access rules of every register, with the block idle and disabled."""
        values = self.register_values()
        self.comment("read-only registers ignore writes")
        for offset in MAPPED:
            if offset in (CTRL, RING_BASE_LO, RING_BASE_HI, RING_SIZE, RING_HEAD, IRQ_STATUS,
                          IRQ_ENABLE, PERF_CTRL):
                continue
            self.emit("rocheck", "%x" % offset, "%x" % (~values[offset] & 0xFFFFFFFF))
        self.comment("reserved bits read zero and write nothing")
        self.set_enable(0)
        self.apbw(IRQ_ENABLE, 0xFFFFFFFF)
        self.apbr(IRQ_ENABLE, 7)
        self.apbw(IRQ_ENABLE, 0x5)
        self.apbr(IRQ_ENABLE, 5)
        self.apbw(IRQ_ENABLE, self.irq_enable)
        self.apbw(RING_BASE_LO, 0xFFFFFFFF)
        self.apbr(RING_BASE_LO, 0xFFFFFFC0)
        self.apbw(RING_BASE_HI, 0xA5A5A5A5)
        self.apbr(RING_BASE_HI, 0xA5A5A5A5)
        self.apbw(RING_SIZE, 0xFFFF0010)
        self.apbr(RING_SIZE, 0x10)
        self.comment("reserved bits of a head write are ignored, so 3 is written")
        self.apbw(RING_HEAD, 0xFFFF0003)
        self.apbr(RING_HEAD, 3)
        self.apbw(RING_HEAD, 0xF)
        self.apbr(RING_HEAD, 0xF)
        self.apbw(RING_HEAD, 0x10)
        self.apbr(RING_HEAD, 0xF)
        self.comment("a write to RING_SIZE sets head and tail to 0")
        self.apbw(RING_SIZE, 8)
        self.apbr(RING_HEAD, 0)
        self.apbr(RING_TAIL, 0)
        self.apbr(RING_SIZE, 8)
        self.comment("CTRL.ABORT reads 0, PERF_CTRL reads 0, address bits 1:0 are ignored")
        self.apbw(CTRL, 0xFFFFFFFE)
        self.apbr(CTRL, 0)
        self.apbr(PERF_CTRL, 0)
        self.apbw(PERF_CTRL, 0xFFFFFFFE)
        self.apbr(ID + 1, ID_VALUE)
        self.apbr(ID + 3, ID_VALUE)
        self.apbw(IRQ_ENABLE + 2, 3)
        self.apbr(IRQ_ENABLE, 3)
        self.apbw(IRQ_ENABLE, self.irq_enable)
        self.comment("IRQ_STATUS is write-one-to-clear, and nothing sets it here")
        self.apbw(IRQ_STATUS, 0xFFFFFFFF)
        self.apbr(IRQ_STATUS, 0)
        self.program_ring(self.case["ring"])

    def step_unmapped(self, step):
        for offset in step.get("offsets", []):
            offset = hexnum(offset)
            if offset in MAPPED:
                raise CaseError("offset %x is mapped" % offset)
            self.emit("apberr", "r", "%x" % offset, 0, 1)
            self.emit("apberr", "w", "%x" % offset, "ffffffff", 1)
            self.emit("apberr", "r", "%x" % offset, 0, 1)
        self.check_registers()

    def step_ringrules(self, step):
        """Ring base and size are written only while disabled and idle, and a head not below
        RING_SIZE is ignored."""
        values = self.register_values()
        self.comment("enabled and idle: base and size writes are ignored")
        self.set_enable(1)
        self.apbw(RING_BASE_LO, 0x12340000)
        self.apbw(RING_BASE_HI, 0x55)
        self.apbw(RING_SIZE, 3)
        for offset in (RING_BASE_LO, RING_BASE_HI, RING_SIZE, RING_HEAD, RING_TAIL):
            self.apbr(offset, values[offset])
        self.apbw(RING_HEAD, self.ring_size)
        self.apbr(RING_HEAD, self.head)
        self.apbw(RING_HEAD, 0xFFFF)
        self.apbr(RING_HEAD, self.head)

        self.comment("disabled while a job is in flight: still ignored")
        first = self.make_job(step.get("job", {"n": 16}))
        second = self.make_job({"n": 5})
        self.queue([first, second])
        self.emit("watch", "r", "%x" % first.scalars_addr, "%x" % (first.scalars_addr + BEAT - 1))
        self.emit("waitacc", 1, self.wait_cycles)
        self.set_enable(0)
        self.apbr(STATUS, 1)
        self.apbw(RING_BASE_LO, 0x12340000)
        self.apbw(RING_SIZE, 3)
        self.apbr(RING_BASE_LO, values[RING_BASE_LO])
        self.apbr(RING_SIZE, values[RING_SIZE])
        self.apbr(RING_HEAD, self.head)

        self.comment("the job in flight completes normally, and the next one is not fetched")
        self.queued = [first]
        self.wait_all()
        self.emit("idle", 2000)
        self.emit("statcount", self.status_writes)
        self.apbr(STATUS, 0)
        self.apbr(RING_TAIL, self.tail)
        self.queued = [second]
        self.arm(second)
        self.set_enable(1)
        self.wait_all()

    def step_qerr(self, step):
        job = self.make_job(step["job"])
        following = self.make_job(step["next"]) if "next" in step else None
        resp = step.get("resp", SLVERR)
        kind = step["kind"]
        abort = step.get("abort")
        if abort and (kind != "status" or job.code != DONE):
            raise CaseError("an abort in a qerr step needs a status error on a job that would end with DONE")
        if abort:
            job.code = ABORTED
            job.status = mm.status_word(ABORTED)
            job.err_index = 0
        self.place(job)
        self.arm(job)
        if following:
            self.place(following)
            self.arm(following)
            self.emit("guard", "r", "%x" % following.desc_addr, "%x" % (following.desc_addr + BEAT - 1))
        lo = job.desc_addr
        if kind == "fetch":
            self.emit("err", "%x" % lo, "%x" % (lo + DESC_BYTES - 1), "r", resp)
        else:
            self.emit("err", "%x" % lo, "%x" % (lo + DESC_BYTES - 1), "w", resp)
            self.status_writes += 1
        self.apbw(RING_HEAD, self.head)
        if abort:
            self.when(abort, job)
            self.apbw(CTRL, 2)
        # a kept status word keeps the job in flight, which the register checks below compare
        self.kept = int(kind == "status")
        self.emit("poll", "%x" % STATUS, 2, 2 | (1 - self.kept), self.wait_cycles)
        self.emit("idle", 4)
        if following:
            # the block stays stopped with the next job in the ring
            self.emit("idle", 300)
            self.emit("statcount", self.status_writes)
        self.emit("unguard")
        self.enable = 0
        self.queue_error = 1
        self.irq_status |= QUEUE_ERROR
        self.qerr = (job.index << 16 | resp << 1 | (kind == "status"), job.desc_addr)
        if abort:
            self.acc_exact = False
        values = self.register_values()
        for offset in (CTRL, STATUS, RING_HEAD, RING_TAIL, QERR_INFO, QERR_ADDR_LO, QERR_ADDR_HI,
                       LAST_STATUS, LAST_INDEX, PERF_JOBS):
            self.apbr(offset, values[offset])
        # the job sets no interrupt bit of its own until its status is written
        self.check_interrupt()
        if kind == "status" and job.code == DONE:
            self.emit("point", "%x" % job.result_addr, job.expect_file)
        if kind == "status" and step.get("abort_kept"):
            self.apbw(CTRL, 2)
            self.emit("idle", 50)
            self.emit("statcount", self.status_writes)
            self.apbr(STATUS, values[STATUS])
        self.emit("errclear")
        if kind == "status":
            self.comment("enable again: the kept status word is written and the job does not run again")
            for lo, size in ((job.desc_addr, DESC_BYTES), (job.points_addr, AREA_ALIGN),
                             (job.scalars_addr, AREA_ALIGN)):
                self.emit("guard", "r", "%x" % lo, "%x" % (lo + size - 1))
            self.emit("guard", "w", "%x" % job.result_addr, "%x" % (job.result_addr + RESULT_BYTES - 1))
        else:
            self.comment("enable again: the block fetches from RING_TAIL")
            self.arm(job)
        self.apbw(IRQ_STATUS, QUEUE_ERROR)
        self.irq_status &= ~QUEUE_ERROR
        self.set_enable(1)
        self.kept = 0
        self.apbr(STATUS + 0, 0, 2)
        self.queued.append(job)
        if following:
            self.arm(following)
            self.queued.append(following)
        self.wait_all()

    def step_stopsweep(self, step):
        if self.queued:
            raise CaseError("stopsweep needs every job finished")
        first_offset, last_offset = step["offsets"]
        abort = step.get("abort", False)
        for offset in range(first_offset, last_offset + 1):
            first = self.make_job(step.get("job", {"n": 1}))
            second = self.make_job(step.get("next", {"n": 1}))
            if first.code != DONE or second.code != DONE:
                raise CaseError("stopsweep jobs must complete with DONE")
            self.comment("%s %d cycles after the status write of ring index %d is accepted"
                         % ("abort" if abort else "disable", offset, self.head))
            self.queue([first, second])
            self.queued = []
            self.emit("watch", "w", "%x" % first.desc_addr, "%x" % (first.desc_addr + BEAT - 1))
            self.emit("waitacc", 1, self.wait_cycles)
            if offset:
                self.emit("idle", offset)
            self.apbw(CTRL, 2 if abort else 0)
            self.enable = 0

            # the second job is either in flight or still queued
            self.complete(first)
            self.emit("statwait", self.status_writes, self.wait_cycles)
            self.emit("poll", "%x" % STATUS, 0, 1, self.wait_cycles)
            self.set_enable(1)
            self.complete(second)
            self.emit("statwait", self.status_writes, self.wait_cycles)
            self.emit("poll", "%x" % STATUS, 0, 1, 1000)
            self.emit("idle", 4)
            self.emit("unguard")
            self.check_job(first)
            if abort:
                # an abort after the fetch ends the second job as ABORTED, before its result write
                second.result_defined = False
                self.acc_exact = False
                self.check_job(second, [DONE, ABORTED])
                self.last_status = None
                self.irq_status = None
                self.apbw(IRQ_STATUS, JOB_DONE | JOB_ERROR)
                self.irq_status = 0
            else:
                self.check_job(second)
            self.check_after_jobs([first, second])

    def step_irqclear(self, step):
        bits = step.get("bits", 7)
        self.apbw(IRQ_STATUS, bits)
        self.irq_status &= ~bits
        self.check_interrupt()

    def step_perfclear(self, step):
        self.apbw(PERF_CTRL, 1)
        self.acc_exact = True
        self.acc_adds = 0
        self.jobs_done = 0
        self.jobs_since_clear = 0
        for offset in COUNTERS:
            self.emit("counter", "%x" % offset, 0)
        self.apbr(PERF_JOBS, 0)

    def step_perf(self, step):
        if self.acc_exact:
            self.emit("counter", "%x" % PERF_ACC_ADDS, "%x" % self.acc_adds)
            self.emit("countermin", "%x" % PERF_ADDS, "%x" % self.acc_adds)
        else:
            self.emit("show64", "%x" % PERF_ACC_ADDS, "perf_acc_adds")
        self.apbr(PERF_JOBS, self.jobs_done)
        if self.jobs_since_clear:
            self.emit("countermin", "%x" % PERF_CYCLES, 1)
            if self.acc_exact and self.acc_adds:
                self.emit("countermin", "%x" % PERF_ACC_CYCLES, 1)
        for offset, label in ((PERF_CYCLES, "perf_cycles"), (PERF_ADDS, "perf_adds"),
                              (PERF_ACC_CYCLES, "perf_acc_cycles"), (PERF_RETRIES, "perf_retries")):
            self.emit("show64", "%x" % offset, label)
        if step.get("rate"):
            self.emit("rate", "acc_issue_rate", "%x" % PERF_ACC_ADDS, "%x" % PERF_ACC_CYCLES)
            self.emit("rate", "adder_utilization", "%x" % PERF_ADDS, "%x" % PERF_CYCLES)

    def run(self):
        case = self.case
        self.emit("config", *case.get("config", [1, 1, 0, 0, 1]))
        self.comment("reset values, read in the first cycles after reset")
        self.check_registers(counters=True)
        if "ring" in case:
            self.program_ring(case["ring"])
        self.set_irq_enable(case.get("irq_enable", 7))
        if case.get("enable", True):
            self.set_enable(1)
        for step in case["steps"]:
            op = step["op"]
            handler = getattr(self, "step_" + op, None)
            if handler is None:
                raise CaseError("unknown step %s" % op)
            handler(step)
        if self.queued:
            self.wait_all()
        self.emit("end")

    def step_wait(self, step):
        self.wait_all()

    def step_enable(self, step):
        self.set_enable(step.get("value", 1))

    def step_irqenable(self, step):
        self.set_irq_enable(step["value"])
        self.check_interrupt()

    def step_readpeak(self, step):
        self.emit("readpeak", step.get("min", 1))

    def step_stallcheck(self, step):
        self.emit("stallcheck", step.get("min", 0))

    def step_config(self, step):
        self.emit("config", *step["args"])

    def step_idle(self, step):
        self.emit("idle", step["cycles"])

    def step_jobcycles(self, step):
        self.emit("jobcycles", step.get("label", "job"))

    def params(self):
        return {
            "FIELD_W": str(self.field_w),
            "MODULUS": "384'h%x" % self.modulus,
            "CURVE_B": str(self.curve_b),
            "SCALAR_MODULUS": "256'h%x" % self.scalar_modulus,
            "WINDOW_BITS": str(self.window_bits),
            "WINDOWS_PER_PASS": str(self.windows_per_pass),
            "REDUCE_SEGMENTS": str(self.reduce_segments),
        }


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: msm_case.py CASE.json OUT")
    path = Path(sys.argv[1])
    out = Path(sys.argv[2])
    out.mkdir(parents=True, exist_ok=True)
    case = json.loads(path.read_text())
    generator = Generator(case, path.stem, out)
    try:
        generator.run()
    except CaseError as error:
        sys.exit("%s: %s" % (path, error))
    (out / "script").write_text("\n".join(generator.lines) + "\n")
    (out / "script.params").write_text(
        "".join("%s=%s\n" % item for item in generator.params().items()))


if __name__ == "__main__":
    main()
