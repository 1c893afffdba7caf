#!/usr/bin/env python3

import json
import os
import random
import sys

import bnt_model as bm

OUTCOMES = {
    "DONE": bm.DONE,
    "BAD_ROOT": bm.BAD_ROOT,
    "NON_CANONICAL": bm.NON_CANONICAL,
    "AXI_ERROR": bm.AXI_ERROR,
    "ABORTED": bm.ABORTED,
    "BAD_DESC": bm.BAD_DESC,
}
OPCODES = {"forward": bm.OP_FORWARD, "inverse": bm.OP_INVERSE, "pointwise": bm.OP_POINTWISE, "reserved": bm.OP_RESERVED}
FULL_MASK = (1 << 512) - 1
STATUS_BYTES_MASK = ((1 << 96) - 1) << 32
ERR_ADDR_MASK = ((1 << 64) - 1) << 64


class CaseError(Exception):
    pass


def hexnum(value):
    if isinstance(value, int):
        return value
    return int(str(value), 16)


def beat_hex(value):
    return "%0128x" % value


def pattern_slot(addr):
    return int.from_bytes(b"\xa5" * 32, "little") ^ addr


class Generator:
    """Scenario script of one case.

    A case is a JSON object:

      build      lanes, log_onchip, field_w, optional modulus (hex) and
                 max_log_n (the expected CAPS.MAX_LOG_N, default
                 min(24, two-adicity, 3 * log_onchip - 6)), and macros (true
                 builds the RAMs over 4,096 bits from the register-file macro
                 models, read by dv/run_top.py)
      seed       seed of the source data
      config     initial memory behaviour [rd_latency, wr_latency, stall_pct, reorder, seed,
                 write_order]; write_order 1 holds each write burst until its response and
                 answers bursts of different AWIDs in a random order, with up to wr_latency
                 cycles added at random
      ring       {"base": hex, "size": n}, programmed before the first step
      irq_enable initial IRQ_ENABLE (default 0)
      enable     set CTRL.ENABLE before the first step (default true)
      wait_cycles  time-out of every wait (default 400000)
      max_cycles   cycle watchdog of the run, read by dv/run_top.py (default
                   its --max-cycles)
      final_check  check every buffer and descriptor before the end (default true)
      buffers    name -> {"addr": hex, "n": elements, "fill": "random" | "corners" |
                 "edge" (product operands in two halves) | "pattern" (default) |
                 "none" (not preloaded, reads as zero), "set": [[index, value], ...]}; a value is
                 "zero", "one", "pm1", "p", "p+1", "high" (bit FIELD_W set),
                 "max" (all 256 bits set), "rmod", "mont_pm1" or a hex number
      expect_equal  pairs of buffers the model must leave equal (a check of the case)
      steps      list of objects with key "op":
        jobs      {"jobs": [job, ...], "wait": true}: write the descriptors at the
                  next ring slots and RING_HEAD, then wait and check; when no job was
                  queued before and the step waits, two jobs with overlapping
                  destinations that both complete with DONE get a write order rule
                  (the script command wrorder) on the parts that only each of them writes
        wait      wait for the queue to drain, then check memory and registers
        random    {"pool": [buffer, ...], "batches", "batch", "seed", "max_log_n",
                  "bad_root_rate"}: batches of random jobs over the pool, of
                  resident sizes unless max_log_n is given
        statwait  wait for every status write the model expects ("count": that many since
                  reset), no checks
        check     check memory and registers ("full": every buffer, "slots": [index, ...]
                  only those descriptors)
        apbw      {"offset": hex, "value": hex, "busy": true when STATUS.BUSY is known to be
                  set, "in_flight": positions among the queued jobs of those that a write of
                  CTRL.ABORT ends} (the model follows the write)
        apbr      {"offset": hex, "expect": hex, "mask": hex}; expect defaults to the model
        poll      {"offset", "expect", "mask", "cycles"}
        irq       {"level": 0 | 1, "cycles": n}
        idle      {"cycles": n}
        config    {"args": [...]}
        err       {"lo": hex or buffer name, "element": i, "hi": hex, "kind": "r" | "w", "resp": 2 | 3,
                  "skip": bursts let through before the first error (four-step jobs only),
                  "delay": cycles added to the latency of the error response}; a job that meets
                  two rules reports the one whose error response arrives first, and the script
                  checks its status against the memory's log of error responses ("overtake": true on
                  the job also requires that response to come from a burst requested after another
                  failing one)
        delay     {"buffer", "element", "length" | "lo", "hi", "kind": "r" | "w", "cycles"}: bursts
                  that touch the range answer that many cycles later
        delayclear
        watch     {"buffer", "element", "length" | "slot", "length", "kind": "r" | "w"}: count
                  the bursts that touch the range (a buffer's or a descriptor's) from here on
        waitacc   {"count", "cycles"}: wait until that many bursts have touched it
        watchcount  {"count"}: exactly that many bursts have touched it
        arhold    {"buffer", "element", "length" | "lo", "hi"}: ARREADY stays low while a read
                  burst that touches the range is offered, which holds every later read back
        arfree    end the hold
        errclear
        abort     {"in_flight": n, "idle": cycles, "writes": n}: wait for n jobs
                  in flight and the given idle cycles, write CTRL.ABORT (back to
                  back when writes > 1), wait for idle
        reset     {"cycles": n, "busy": true, "idle": cycles}: reset in the middle
                  of the queued jobs, the given cycles after STATUS.BUSY is seen
        ring      {"base": hex, "size": n}
        period    {"first", "last", "max"}
        cycles    {"label": text}
        show      {"offset": hex, "label": text}
        utilization {"min": percent}: PERF_LANE_OPS over LANES times the cycles from the last
                  descriptor fetch to the last status write, at least min percent; it must
                  follow a statwait or wait that covers every status write so far
        stallcheck {"min": n}: with the bus idle, compare the PERF_STALL counters with the
                  testbench's counts since the last clear; AR, AW and W need at least n stalls
        apberr    {"kind": "r" | "w", "offset": hex, "value": hex, "expect": 0 | 1}: the access
                  ends with that PSLVERR, and a read with PSLVERR returns zero
        rocheck   {"offset": hex, "value": hex}: a write of the value leaves the register as read

    A jobs step may give "fetched": the model runs that many of the queued jobs, and the case
    must clear CTRL.ENABLE before the block fetches the next one.

    A job is {"type": "forward" | "inverse" | "pointwise" | "reserved",
    "log_n", "layout", "coset", "irq", "src", "dst", "src2" (buffer names or
    hex), "src_offset", "dst_offset", "src2_offset" (bytes added),
    "root": "primitive" | "inverse" | "half" (its square) | "double" (a
    root of order 2N) | "one" | "plus_p" (P added) | "high" (bit FIELD_W set) |
    "top" (bit 255 set) | "max" | hex, "root_power" (odd power of the primitive root),
    "coset_gen": "gen" | "inverse" | "plus_p" | "high" | "max" | "zero" | hex,
    "ctrl_reserved": hex, "reserved_fill": byte, "expect": outcome name}.
    Expected values come from bnt_model only; "expect" is a sanity check of
    the case itself and stops generation when the model disagrees.
    """

    def __init__(self, case, name):
        self.case = case
        self.name = name
        build = case["build"]
        self.field_w = build["field_w"]
        modulus = hexnum(build["modulus"]) if "modulus" in build else bm.MODULI[self.field_w]
        self.block = bm.Block(build["lanes"], build["log_onchip"], self.field_w, modulus, build.get("max_log_n"))
        self.fld = self.block.fld
        self.rng = random.Random(case.get("seed", 1))
        self.wait_cycles = case.get("wait_cycles", 400000)
        self.preload = []
        self.body = []
        self.preloaded = set()
        self.buffers = {}
        self.used_slots = {}
        self.next_slot = 0
        self.pending = []
        self.dirty = set()
        self.log_position = None
        self.error_checks = []
        self.order_check = False
        self.status_awaited = 0

    # output

    def emit(self, *tokens):
        self.body.append(" ".join(str(t) for t in tokens))

    def comment(self, text):
        self.body.append("# " + text)

    def apbw(self, offset, value, busy=False):
        self.emit("apbw", "%x" % offset, "%x" % value)
        self.block.apb_write(offset, value, busy)

    def apbr(self, offset, expect=None, mask=0xFFFFFFFF):
        if expect is None:
            expect = self.block.register(offset)
        self.emit("apbr", "%x" % offset, "%x" % expect, "%x" % mask)

    # memory image

    def value_of(self, spec):
        p = self.fld.p
        named = {
            "zero": 0,
            "one": 1,
            "pm1": p - 1,
            "p": p,
            "p+1": p + 1,
            "max": bm.SLOT_MASK,
            "rmod": self.fld.r_mod,
            "mont_pm1": p - self.fld.r_mod,
        }
        if spec in named:
            return named[spec]
        if spec == "high":
            return self.high_bit() | 1
        return hexnum(spec)

    def high_bit(self):
        if self.field_w == 256:
            raise CaseError("no bit above FIELD_W in a 256-bit build")
        return 1 << self.field_w

    def fill_buffer(self, name, spec):
        addr = hexnum(spec["addr"])
        n = spec["n"]
        kind = spec.get("fill", "pattern")
        p = self.fld.p
        if kind == "random":
            values = [self.rng.randrange(p) for _ in range(n)]
            corners = [0, 1, p - 1]
            for position, value in zip([1, n // 2, n - 1], corners):
                if n >= 4:
                    values[position] = value
        elif kind == "corners":
            cycle = [0, 1, p - 1, self.fld.r_mod, p - self.fld.r_mod]
            values = [cycle[i % len(cycle)] for i in range(n)]
        elif kind == "edge":
            values = self.edge_pairs(n // 2)
        elif kind == "pattern":
            values = [pattern_slot(addr + bm.SLOT_BYTES * i) for i in range(n)]
        elif kind == "none":
            if spec.get("set"):
                raise CaseError("buffer %s is not preloaded, so it takes no set" % name)
            self.buffers[name] = (addr, n)
            return
        else:
            raise CaseError("unknown fill %s" % kind)
        for index, value in spec.get("set", []):
            values[index] = self.value_of(value)
        self.buffers[name] = (addr, n)
        self.block.mem.write_vector(addr, values)
        for base in bm.beats_of(addr, bm.SLOT_BYTES * n):
            self.preload_beat(base)

    def edge_pairs(self, count):
        """Operands x (first half) and y (second half) whose Montgomery sum (x*y + m*p) / R lands just below p, or just above it."""
        fld = self.fld
        p = fld.p
        q = -pow(p, -1, fld.radix) % fld.radix
        xs = []
        ys = []
        while len(xs) < count:
            below = len(xs) % 2 == 0
            target = p - 1 - self.rng.randrange(4) if below else self.rng.randrange(4)
            x = self.rng.randrange(1, p)
            y = target * fld.radix * pow(x, -1, p) % p
            m = x * y * q % fld.radix
            total = (x * y + m * p) // fld.radix
            if (total < p) == below:
                xs.append(x)
                ys.append(y)
        return xs + ys

    def preload_beat(self, base):
        if base in self.preloaded:
            raise CaseError("two preloads of beat %x" % base)
        self.preloaded.add(base)
        self.preload.append("mem %x %s" % (base, beat_hex(self.block.mem.beats.get(base, 0))))

    def address(self, value, offset=0):
        if value is None:
            return 0
        if isinstance(value, str) and value in self.buffers:
            return self.buffers[value][0] + offset
        return hexnum(value) + offset

    # descriptors

    def root_value(self, job, n):
        fld = self.fld
        spec = job.get("root", "inverse" if job.get("type") == "inverse" else "primitive")
        if spec == "max":
            return bm.SLOT_MASK
        if isinstance(spec, str) and spec in ("primitive", "inverse", "half", "double", "one", "plus_p", "high", "top"):
            w = pow(fld.root_of_unity(n), job.get("root_power", 1), fld.p)
            if spec == "inverse":
                w = fld.inverse(w)
            elif spec == "half":
                w = pow(w, 2, fld.p)
            elif spec == "double":
                w = fld.root_of_unity(2 * n)
            elif spec == "one":
                w = 1
            value = fld.to_mont(w)
            if spec == "plus_p":
                value += fld.p
            elif spec == "high":
                value |= self.high_bit()
            elif spec == "top":
                value |= 1 << 255
            return value
        return hexnum(spec)

    def coset_value(self, job):
        fld = self.fld
        spec = job.get("coset_gen", "gen" if job.get("coset") else "zero")
        g = fld.nonresidue()
        if spec == "gen":
            return fld.to_mont(g)
        if spec == "inverse":
            return fld.to_mont(fld.inverse(g))
        if spec == "plus_p":
            return fld.to_mont(g) + fld.p
        if spec == "high":
            return fld.to_mont(g) | self.high_bit()
        if spec == "zero":
            return 0
        if spec == "max":
            return bm.SLOT_MASK
        return hexnum(spec)

    def descriptor(self, job):
        log_n = job["log_n"]
        n = 1 << log_n
        opcode = job["opcode"] if "opcode" in job else OPCODES[job["type"]]
        transform = opcode in (bm.OP_FORWARD, bm.OP_INVERSE)
        root_n = n if 1 <= log_n <= self.fld.adicity else 2
        fill = job.get("reserved_fill", 0)
        return bm.Descriptor(
            opcode=opcode,
            log_n=log_n,
            coset=job.get("coset", 0),
            layout=job.get("layout", 0),
            irq=job.get("irq", 0),
            ctrl_reserved=hexnum(job.get("ctrl_reserved", 0)),
            src=self.address(job.get("src"), job.get("src_offset", 0)),
            dst=self.address(job.get("dst"), job.get("dst_offset", 0)),
            src2=self.address(job.get("src2"), job.get("src2_offset", 0)),
            reserved=bytes([fill]) * 24,
            root=self.root_value(job, root_n) if transform or "root" in job else 0,
            coset_gen=self.coset_value(job),
        )

    def place(self, desc):
        block = self.block
        if block.ring_size == 0:
            raise CaseError("no ring programmed")
        index = self.next_slot
        self.next_slot = (index + 1) % block.ring_size
        addr = block.desc_addr(index)
        for name, (base, n) in self.buffers.items():
            if bm.overlaps(base, bm.SLOT_BYTES * n, addr, bm.DESC_BYTES):
                raise CaseError("descriptor %d overlaps buffer %s" % (index, name))
        block.mem.write_bytes(addr, desc.pack())
        for base in (addr, addr + 64):
            if base in self.preloaded:
                self.emit("mem", "%x" % base, beat_hex(block.mem.beats[base]))
            else:
                self.preload_beat(base)
        block.choices.pop(addr, None)
        block.status_unknown.discard(addr)
        block.err_addr_unknown.discard(addr)
        self.used_slots[addr] = index
        return index

    # steps

    def step_jobs(self, step):
        block = self.block
        jobs = step["jobs"]
        if len(self.pending) + len(jobs) >= max(block.ring_size, 1):
            raise CaseError("more jobs than the ring holds")
        indices = []
        for job in jobs:
            desc = self.descriptor(job)
            indices.append((self.place(desc), job))
            self.dirty.update(name for name, (base, n) in self.buffers.items()
                              if bm.overlaps(base, bm.SLOT_BYTES * n, desc.dst, bm.SLOT_BYTES * desc.n))
        self.check_hazards(self.pending + [index for index, _ in indices])
        self.log_position = len(self.body) if not self.pending else None
        before = len(block.job_log)
        if "fetched" in step:
            if step.get("wait", True):
                raise CaseError("a step with a fetch limit must not wait")
            block.fetch_limit = step["fetched"]
        self.apbw(bm.REG_RING_HEAD, self.next_slot)
        self.pending += [index for index, _ in indices]
        self.check_expectations(indices, block.job_log[before:])
        self.queue_error_checks(indices, block.job_log[before:])
        if step.get("wait", True) and self.log_position is not None:
            self.order_rules(block.job_log[before:])
        if step.get("wait", True):
            self.step_wait({})

    def order_rules(self, log):
        """A write order rule for every two jobs of one step whose destinations overlap and which
        both complete with DONE. Each rule takes the largest part of either destination that no
        other job of the step writes, so every write to it belongs to that job."""
        block = self.block
        spans = [(index, desc.dst, desc.dst + bm.SLOT_BYTES * desc.n) for index, desc, _ in log]
        done = [(index, desc) for index, desc, outcome in log
                if outcome.status == bm.DONE and not block.runs_alone(desc)]
        lines = []
        for position, (first, first_desc) in enumerate(done):
            for later, later_desc in done[position + 1 :]:
                if not bm.overlaps(first_desc.dst, bm.SLOT_BYTES * first_desc.n, later_desc.dst,
                                   bm.SLOT_BYTES * later_desc.n):
                    continue
                own_first = own_part(first, spans)
                own_later = own_part(later, spans)
                if own_first and own_later:
                    lines.append("wrorder %x %x %x %x" % (own_first[0], own_first[1] - 1, own_later[0], own_later[1] - 1))
        self.body[self.log_position : self.log_position] = lines
        if lines:
            self.order_check = True

    def check_hazards(self, indices):
        """Reject a later job writing what an earlier job in flight reads. A four-step job or a
        pointwise job of several chunks runs alone, so it is never in flight with another job, and
        neither are the jobs on its two sides."""
        block = self.block
        descs = [bm.Descriptor.unpack(block.mem.read_bytes(block.desc_addr(i), bm.DESC_BYTES)) for i in indices]
        for later in range(len(descs)):
            for earlier in range(max(0, later - 2), later):
                a = descs[earlier]
                b = descs[later]
                if block.bad_descriptor(a) or block.bad_descriptor(b):
                    continue
                if any(block.runs_alone(d) for d in descs[earlier : later + 1]):
                    continue
                length_a = bm.SLOT_BYTES * a.n
                length_b = bm.SLOT_BYTES * b.n
                sources = [a.src] + ([a.src2] if a.opcode == bm.OP_POINTWISE else [])
                for source in sources:
                    if bm.overlaps(source, length_a, b.dst, length_b):
                        raise CaseError("job %d writes the source of job %d while both can be in flight" % (later, earlier))

    def check_expectations(self, indices, log):
        by_index = {}
        for index, desc, outcome in log:
            by_index[index] = outcome
        for index, job in indices:
            if "expect" not in job or index not in by_index:
                continue
            code = by_index[index].status & 0xF
            if code != OUTCOMES[job["expect"]]:
                raise CaseError("job at slot %d: model gives code %d, case expects %s" % (index, code, job["expect"]))

    def queue_error_checks(self, indices, log):
        """A job that meets several error rules is checked against the memory's log."""
        jobs = dict(indices)
        for index, desc, outcome in log:
            if not outcome.candidates:
                continue
            if self.log_position is None:
                raise CaseError("job at slot %d meets several error rules with other jobs still queued before it" % index)
            if self.body[self.log_position] != "errlog":
                self.body.insert(self.log_position, "errlog")
            overtake = int(bool(jobs.get(index, {}).get("overtake")))
            words = ["errfirst", "%x" % self.block.desc_addr(index), overtake, len(outcome.candidates)]
            for rule, status in outcome.candidates:
                words += [rule.kind, "%x" % rule.lo, "%x" % rule.hi, "%x" % status]
            self.error_checks.append(words)

    def step_random(self, step):
        """Batches of random jobs over a pool of buffers, redrawn when a job would write what an earlier job of the batch reads."""
        pool = step["pool"]
        max_log = step.get("max_log_n", min(self.block.max_log_n, self.block.log_onchip))
        rng = random.Random(step.get("seed", 1))
        for _ in range(step["batches"]):
            jobs = []
            while len(jobs) < rng.randint(1, step.get("batch", 4)):
                kind = rng.choice(["forward", "inverse", "forward", "inverse", "pointwise"])
                job = {
                    "type": kind,
                    "log_n": rng.randint(1, max_log),
                    "layout": rng.randint(0, 1),
                    "coset": int(rng.random() < 0.3),
                    "src": rng.choice(pool),
                    "src2": rng.choice(pool),
                    "dst": rng.choice(pool),
                    "root_power": rng.choice([1, 1, 3, 5, 7]),
                }
                if kind == "inverse":
                    job["coset_gen"] = "inverse"
                if rng.random() < step.get("bad_root_rate", 0.1):
                    job["root"] = rng.choice(["half", "plus_p", "one"])
                if not self.hazard_free(jobs + [job]):
                    continue
                jobs.append(job)
            self.step_jobs({"jobs": jobs})

    def step_utilization(self, step):
        bound = step.get("min")
        if not isinstance(bound, int) or not 0 < bound <= 100:
            raise CaseError("utilization needs a min between 1 and 100 percent")
        if self.block.status_writes == 0 or self.status_awaited != self.block.status_writes:
            raise CaseError("utilization before the status write of its job")
        self.emit("utilization", bound)

    def hazard_free(self, jobs):
        for later, job in enumerate(jobs):
            for earlier in jobs[max(0, later - 2) : later]:
                reads = [earlier["src"]] + ([earlier["src2"]] if earlier["type"] == "pointwise" else [])
                if job["dst"] in reads:
                    return False
        return True

    def step_statwait(self, step):
        count = step.get("count", self.block.status_writes)
        if count > self.block.status_writes:
            raise CaseError("statwait for %d status writes, the model makes %d" % (count, self.block.status_writes))
        self.emit("statwait", count, step.get("cycles", self.wait_cycles))
        self.status_awaited = count

    def step_wait(self, step):
        block = self.block
        cycles = step.get("cycles", self.wait_cycles)
        if block.kept:
            # kept jobs stay in flight, and no register shows when their work is done
            self.emit("statwait", block.status_writes, cycles)
            self.status_awaited = block.status_writes
            self.emit("poll", "%x" % bm.REG_STATUS, "%x" % block.register(bm.REG_STATUS), "73", cycles)
        elif block.queue_error:
            self.emit("poll", "%x" % bm.REG_STATUS, "2", "3", cycles)
        else:
            self.emit("statwait", block.status_writes, cycles)
            self.status_awaited = block.status_writes
            self.emit("poll", "%x" % bm.REG_STATUS, "0", "1", cycles)
        for words in self.error_checks:
            self.emit(*words)
        self.error_checks = []
        if self.order_check:
            self.emit("ordercheck")
            self.order_check = False
        self.pending = self.open_jobs() if block.kept else []
        if step.get("check", True):
            self.step_check({})

    def open_jobs(self):
        """Ring indices from RING_TAIL up to RING_HEAD: kept jobs, then queued ones."""
        block = self.block
        if block.ring_size == 0:
            return []
        return [(block.tail + step) % block.ring_size for step in range((block.head - block.tail) % block.ring_size)]

    def destinations(self, indices):
        block = self.block
        names = set()
        for index in indices:
            desc = bm.Descriptor.unpack(block.mem.read_bytes(block.desc_addr(index), bm.DESC_BYTES))
            names.update(name for name, (base, n) in self.buffers.items()
                         if bm.overlaps(base, bm.SLOT_BYTES * n, desc.dst, bm.SLOT_BYTES * desc.n))
        return names

    def step_check(self, step):
        """Check descriptors, the buffers written since the last check (every buffer when full) and
        registers. A kept job may still be writing its destination, so that buffer waits for a later
        check, and the destination of a queued job is checked again once the job has run."""
        block = self.block
        mem = block.mem
        if "slots" in step:
            for index in step["slots"]:
                addr = block.desc_addr(index)
                for base in (addr, addr + 64):
                    self.emit("check", "%x" % base, beat_hex(mem.beats.get(base, 0)), beat_hex(FULL_MASK))
            return
        names = sorted(self.buffers) if step.get("full") else sorted(self.dirty)
        kept = self.destinations(index for index, _, _ in block.kept)
        names = [name for name in names if name not in kept]
        self.dirty = (self.dirty | kept) & self.destinations(self.open_jobs())
        for addr in sorted(self.used_slots):
            for base in (addr, addr + 64):
                value = mem.beats.get(base, 0)
                if base in block.choices:
                    first, second = block.choices[base]
                    mask = FULL_MASK ^ ERR_ADDR_MASK if base in block.err_addr_unknown else FULL_MASK
                    self.emit("checkany", "%x" % base, beat_hex(mask), beat_hex(first), beat_hex(second))
                elif base in block.status_unknown:
                    mask = FULL_MASK ^ STATUS_BYTES_MASK
                    self.emit("check", "%x" % base, beat_hex(value & mask), beat_hex(mask))
                else:
                    self.emit("check", "%x" % base, beat_hex(value), beat_hex(FULL_MASK))
        for name in names:
            base, n = self.buffers[name]
            for beat in bm.beats_of(base, bm.SLOT_BYTES * n):
                if beat in mem.undefined:
                    continue
                self.emit("check", "%x" % beat, beat_hex(mem.beats.get(beat, 0)), beat_hex(FULL_MASK))
        self.check_registers()

    def check_registers(self):
        block = self.block
        self.apbr(bm.REG_CTRL)
        self.apbr(bm.REG_STATUS, mask=0x73)
        self.apbr(bm.REG_RING_HEAD)
        self.apbr(bm.REG_RING_TAIL)
        self.apbr(bm.REG_LAST_STATUS, mask=block.last_status_mask)
        self.apbr(bm.REG_LAST_INDEX)
        self.apbr(bm.REG_PERF_JOBS)
        if block.queue_error:
            self.apbr(bm.REG_QERR_INFO)
            self.apbr(bm.REG_QERR_ADDR_LO)
            self.apbr(bm.REG_QERR_ADDR_HI)
        if block.irq_status_known:
            self.apbr(bm.REG_IRQ_STATUS)
            self.emit("irq", block.irq_level(), 4)

    def step_abort(self, step):
        block = self.block
        count = step.get("in_flight", len(self.pending))
        if count != len(self.pending) or count > 3:
            raise CaseError("abort needs every queued job in flight, at most three")
        self.emit("poll", "%x" % bm.REG_STATUS, "%x" % (count << 4), "70", step.get("cycles", self.wait_cycles))
        if step.get("idle"):
            self.emit("idle", step["idle"])
        for _ in range(step.get("writes", 1)):
            self.apbw(bm.REG_CTRL, 2)
        self.emit("poll", "%x" % bm.REG_STATUS, "0", "1", self.wait_cycles)
        block.abort_jobs(self.pending)
        self.pending = []
        self.step_check({})

    def step_reset(self, step):
        block = self.block
        if step.get("busy", True):
            self.emit("poll", "%x" % bm.REG_STATUS, "1", "1", self.wait_cycles)
        if step.get("idle"):
            self.emit("idle", step["idle"])
        self.emit("reset", step.get("cycles", 4))
        block.lose_jobs(self.pending)
        self.pending = []
        block.reset()
        self.next_slot = 0

    def step_ring(self, step):
        base = hexnum(step["base"])
        self.apbw(bm.REG_RING_BASE_LO, base & 0xFFFFFFFF)
        self.apbw(bm.REG_RING_BASE_HI, base >> 32)
        self.apbw(bm.REG_RING_SIZE, step["size"])
        self.next_slot = 0

    def step_err(self, step):
        if "buffer" in step:
            base, _ = self.buffers[step["buffer"]]
            lo = base + bm.SLOT_BYTES * step.get("element", 0)
        elif "slot" in step:
            lo = self.block.desc_addr(step["slot"])
        else:
            lo = hexnum(step["lo"])
        hi = hexnum(step["hi"]) if "hi" in step else lo + step.get("length", 64) - 1
        kind = step["kind"]
        resp = step.get("resp", bm.RESP_SLVERR)
        skip = step.get("skip", 0)
        delay = step.get("delay", 0)
        self.block.rules.append(bm.ErrRule(lo, hi, kind, resp, skip, delay))
        tail = [skip, delay] if delay else [skip] if skip else []
        self.emit("err", "%x" % lo, "%x" % hi, kind, resp, *tail)

    def range_of(self, step):
        if "buffer" in step:
            base, _ = self.buffers[step["buffer"]]
            lo = base + bm.SLOT_BYTES * step.get("element", 0)
        else:
            lo = hexnum(step["lo"])
        hi = hexnum(step["hi"]) if "hi" in step else lo + step.get("length", 64) - 1
        return lo, hi

    def step_delay(self, step):
        lo, hi = self.range_of(step)
        self.emit("delay", "%x" % lo, "%x" % hi, step["kind"], step["cycles"])

    def step_watch(self, step):
        if "slot" in step:
            lo = self.block.desc_addr(step["slot"])
            length = step.get("length", bm.DESC_BYTES)
        else:
            base, _ = self.buffers[step["buffer"]]
            lo = base + bm.SLOT_BYTES * step.get("element", 0)
            length = step.get("length", 64)
        self.emit("watch", step["kind"], "%x" % lo, "%x" % (lo + length - 1))

    def step_apbw(self, step):
        offset = hexnum(step["offset"])
        value = hexnum(step["value"])
        self.apbw(offset, value, step.get("busy", False))
        if "in_flight" in step:
            if offset != bm.REG_CTRL or not value & 2:
                raise CaseError("in_flight goes with a write of CTRL.ABORT")
            self.block.abort_jobs([self.pending[position] for position in step["in_flight"]])

    def step_irq(self, step):
        level = step["level"]
        if level != self.block.irq_level():
            raise CaseError("case waits for irq %d, model gives %d" % (level, self.block.irq_level()))
        self.emit("irq", level, step.get("cycles", 1000))

    def run_step(self, step):
        op = step["op"]
        if "comment" in step:
            self.comment(step["comment"])
        if op == "jobs":
            self.step_jobs(step)
        elif op == "wait":
            self.step_wait(step)
        elif op == "random":
            self.step_random(step)
        elif op == "statwait":
            self.step_statwait(step)
        elif op == "check":
            self.step_check(step)
        elif op == "apbw":
            self.step_apbw(step)
        elif op == "apbr":
            expect = hexnum(step["expect"]) if "expect" in step else None
            self.apbr(hexnum(step["offset"]), expect, hexnum(step.get("mask", "ffffffff")))
        elif op == "poll":
            self.emit("poll", step["offset"], step["expect"], step.get("mask", "ffffffff"), step.get("cycles", self.wait_cycles))
        elif op == "irq":
            self.step_irq(step)
        elif op == "idle":
            self.emit("idle", step["cycles"])
        elif op == "config":
            self.emit("config", *step["args"])
        elif op == "err":
            self.step_err(step)
        elif op == "watch":
            self.step_watch(step)
        elif op == "waitacc":
            self.emit("waitacc", step.get("count", 1), step.get("cycles", self.wait_cycles))
        elif op == "watchcount":
            self.emit("watchcount", step["count"])
        elif op == "arhold":
            lo, hi = self.range_of(step)
            self.emit("arhold", "%x" % lo, "%x" % hi)
        elif op == "arfree":
            self.emit("arfree")
        elif op == "errclear":
            self.block.rules = []
            self.emit("errclear")
        elif op == "delay":
            self.step_delay(step)
        elif op == "delayclear":
            self.emit("delayclear")
        elif op == "abort":
            self.step_abort(step)
        elif op == "reset":
            self.step_reset(step)
        elif op == "ring":
            self.step_ring(step)
        elif op == "period":
            self.emit("period", step["first"], step["last"], step["max"])
        elif op == "cycles":
            self.emit("cycles", step["label"])
        elif op == "show":
            self.emit("show", step["offset"], step["label"])
        elif op == "utilization":
            self.step_utilization(step)
        elif op == "stallcheck":
            self.emit("stallcheck", step.get("min", 1))
        elif op == "apberr":
            kind = step["kind"]
            value = hexnum(step.get("value", "0"))
            self.emit("apberr", kind, "%x" % hexnum(step["offset"]), "%x" % value, step.get("expect", 1))
            if kind == "w" and not step.get("expect", 1):
                self.block.apb_write(hexnum(step["offset"]), value)
        elif op == "rocheck":
            self.emit("rocheck", "%x" % hexnum(step["offset"]), "%x" % hexnum(step.get("value", "ffffffff")))
        else:
            raise CaseError("unknown step %s" % op)

    def generate(self):
        case = self.case
        for name in sorted(case.get("buffers", {})):
            self.fill_buffer(name, case["buffers"][name])
        self.check_buffer_overlap()
        self.emit("config", *case.get("config", [20, 10, 10, 1, 1]))
        if "ring" in case:
            self.step_ring(case["ring"])
        if case.get("irq_enable"):
            self.apbw(bm.REG_IRQ_ENABLE, case["irq_enable"])
        if case.get("enable", True):
            self.apbw(bm.REG_CTRL, 1)
        for step in case["steps"]:
            self.run_step(step)
        for first, second in case.get("expect_equal", []):
            if self.read_buffer(first) != self.read_buffer(second):
                raise CaseError("model: buffers %s and %s differ" % (first, second))
        if case.get("final_check", True):
            self.comment("every buffer")
            self.step_check({"full": True})
        self.emit("end")

    def read_buffer(self, name):
        base, n = self.buffers[name]
        return self.block.mem.read_vector(base, n)

    def check_buffer_overlap(self):
        items = sorted(self.buffers.items(), key=lambda item: item[1][0])
        for (name_a, (a, n_a)), (name_b, (b, _)) in zip(items, items[1:]):
            if a + bm.SLOT_BYTES * n_a > b:
                raise CaseError("buffers %s and %s overlap" % (name_a, name_b))

    def params(self):
        build = self.case["build"]
        lines = [
            "LANES=%d" % build["lanes"],
            "LOG_ONCHIP=%d" % build["log_onchip"],
            "FIELD_W=%d" % self.field_w,
            "MODULUS=256'h%064x" % self.fld.p,
        ]
        return "\n".join(lines) + "\n"

    def script(self):
        head = ["# %s" % self.name]
        if "description" in self.case:
            head.append("# " + self.case["description"])
        return "\n".join(head + self.preload + self.body) + "\n"


def own_part(index, spans):
    """The longest run of a job's destination that no other job of the list writes."""
    pieces = [(lo, hi) for other, lo, hi in spans if other == index]
    for other, lo, hi in spans:
        if other == index:
            continue
        pieces = [piece for start, end in pieces
                  for piece in ((start, min(end, lo)), (max(start, hi), end)) if piece[0] < piece[1]]
    return max(pieces, key=lambda piece: piece[1] - piece[0]) if pieces else None


def case_names(folder):
    return sorted(name[:-5] for name in os.listdir(folder) if name.endswith(".json"))


USAGE = """usage: gen_case.py CASE.json OUTDIR   writes OUTDIR/NAME.script and NAME.script.params
       gen_case.py --list [CASEDIR]   prints the case names
"""


def main(argv):
    here = os.path.dirname(os.path.abspath(__file__))
    default_cases = os.path.join(here, "..", "tests", "cases")
    if len(argv) >= 2 and argv[1] == "--list":
        for name in case_names(argv[2] if len(argv) > 2 else default_cases):
            print(name)
        return 0
    if len(argv) != 3:
        sys.stderr.write(USAGE)
        return 2
    path, outdir = argv[1], argv[2]
    name = os.path.splitext(os.path.basename(path))[0]
    with open(path) as handle:
        case = json.load(handle)
    generator = Generator(case, name)
    try:
        generator.generate()
    except (CaseError, bm.ModelError) as error:
        sys.stderr.write("%s: %s\n" % (path, error))
        return 1
    os.makedirs(outdir, exist_ok=True)
    script_path = os.path.join(outdir, name + ".script")
    with open(script_path, "w") as handle:
        handle.write(generator.script())
    with open(script_path + ".params", "w") as handle:
        handle.write(generator.params())
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
