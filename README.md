# Bandoneon-NTT

Bandoneon-NTT is a number-theoretic transform engine over the BLS12-381
scalar field for a proving ASIC. Software queues job descriptors in a ring
in memory. The engine fetches them over its AXI4 master, transforms the
data in an on-chip scratchpad with up to four butterfly lanes, each built
around a fully pipelined 256-bit Montgomery multiplier, and writes the
result and a status word back to memory. Transforms larger than the
scratchpad run as four-step transforms through memory. The target is ASAP7
at 320 MHz.

```
         APB                                AXI4 master, 512 bits
          |                          AR, R |              | AW, W, B
     +----v----+     +------------+   +----v-----+   +----v-----+
     | bnt_csr |<--->| cmd_queue  |<->|  dma_rd  |   |  dma_wr  |<--+
     +----+----+     +-----+------+   +--+----+--+   +----^-----+   |
          |                | jobs        |    |           |         |
        o_irq        +-----v------+      |    |   store   |  status |
                     |  bnt_seq   |------+----|-----------+---------+
                     | (four-step |    load   |
                     |  passes)   |           |
                     +--+-------+-+           |
              tables    |       | compute     |
     +------------------v-+   +-v----------+  |  +---------------------+
     | bnt_twiddle        |-->|  bnt_agen  |<-+->| bnt_spad            |
     | mont_mul, factor   |<--| batches of |     | 2 buffers x 8 banks |
     | stream, 2 buffers  |   | transforms |     | XOR swizzle         |
     +--------------------+   +--+------^--+     +---------------------+
                                 |      |
                              +--v------+--+
                              | LANES x    |
                              | bnt_lane   |
                              | (mont_mul) |
                              +------------+
```

## Features

- Forward, inverse, coset and pointwise jobs from 2 points up to
  2^LOG_ONCHIP points resident in the scratchpad, natural or bit-reversed
  layout.
- Forward and inverse transforms above 2^LOG_ONCHIP points, up to
  2^MAX_LOG_N (2^24 in the full build), as four-step transforms in two or
  three passes through memory. Column passes move 256-byte tiles at the row
  pitch, and the inter-pass twiddles are generated one batch ahead on the
  twiddle unit's own multiplier. Natural layout adds a bit-reversal pass
  that exchanges square groups of whole tiles through the scratchpad, and
  coset factors are split between the inter-pass factors and a table of one
  column's length.
- Pointwise jobs above 2^LOG_ONCHIP elements in chunks, with the second
  operand of each chunk loaded into a twiddle buffer.
- Descriptor ring with up to three jobs in flight, so one job loads while
  another computes and a third is stored. Jobs complete in ring order, and
  jobs that read or write an earlier job's destination wait for its writes.
  A four-step job runs alone.
- Every input is checked: an element not below the modulus is reported
  with its index and never reduced, and a root whose half power is not -1
  is rejected before anything is written.
- Montgomery multiplier with three Karatsuba levels, CSD constant products
  for Q and P, one product per cycle at a fixed latency of 34 cycles.
- Eight-bank scratchpad with XOR-swizzled addressing, conflict free for
  every stage, every DMA beat, bit-reversed loads and column tiles.
- AXI4 master with 32 read IDs, out-of-order and interleaved read data,
  4 KiB burst splitting, strided tiles and per-job error reporting.
- Performance counters for busy cycles, lane slots and scale slots, and
  stall counters for each AXI channel.
- Parameters: `LANES` (1, 2, 4), `LOG_ONCHIP` (4 to 12), `FIELD_W` and
  `MODULUS` (tested at 16, 32, 64 and 256 bits), each on the resident and
  the four-step path.

The interface is specified in [doc/interface.rst](doc/interface.rst), the
units in [doc/architecture.rst](doc/architecture.rst), the review findings
in [doc/design_review.rst](doc/design_review.rst), the test plan in
[doc/test_plan.rst](doc/test_plan.rst) and the proofs in
[doc/formal.rst](doc/formal.rst). Software uses the register header
`sw/bnt_regs.h`.

## Building and testing

```
make check
```

This is the command that CI runs (`.ci/run`, which also installs the
Python packages it needs). It runs `lint`, `elab`, `test`, `formal` and
`formal-sim` side by side, then `coverage`, then `mutants`. It took
19 minutes on an 8-core machine in a clean clone with an empty `HOME`,
while a long simulation ran beside it. The tools behind
each target, with their versions, are listed in
[tools/README.rst](tools/README.rst).

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang, each waiver with its reason in `dv/lint` |
| `elab` | design rule check of the whole design in synthesis |
| `test` | model self-checks, unit testbenches, top-level cases |
| `test-verilator` | a subset of the top-level cases under Verilator |
| `coverage` | line and branch coverage under Verilator, and the test plan's cover points |
| `formal` | SymbiYosys proofs |
| `formal-sim` | the proofs' properties as concurrent assertions in simulation |
| `mutants` | deliberate test bugs from `mutants/table.csv`, each in a copy of the tree |
| `synth`, `synth-mul`, `synth-lane` | synthesis and timing at the ASAP7 slow corner, 320 MHz |

Five long runs are kept out of `make check`, because
they take from minutes to hours in the simulator. Their sources are filled
from a seed in the testbench, so no script holds the vectors.

| Target | What it runs |
|---|---|
| `test-long-2p24` | at 256 bits, an N=2 job, a 2^24-point forward job and the inverse job in place, with sampled outputs compared with direct evaluation of the transform and the round trip compared with the input regenerated from its seed |
| `test-long-2p24-w64` | the same N=2 and 2^24-point forward jobs at a field width of 64 bits, with sampled outputs compared with direct evaluation |
| `test-long-2p20-w256` | the 2^20-point forward job of the lane utilization target at 256 bits, a read latency of 150 cycles and 20% ready stalls, which prints `PERF_CYCLES`, `PERF_LANE_OPS` and `PERF_SCALE_OPS` and checks the utilization against the target |
| `test-long-2p21-coset` | at 32 bits, a 2^21-point inverse coset job and a forward coset round trip in place, with sampled outputs compared with direct evaluation and the round trip compared with its input |
| `test-long-2p20-coset-perf` | at 32 bits, a 2^20-point inverse coset job alone with a read latency of 150 cycles and 20% ready stalls, which prints the performance counters |

## Measured results

Each figure names the make target that measured it. Cycle counts come
from the top-level cases, which run with a read latency of 150 cycles and
ready signals withheld on a random 20% of cycles where the case says so.
Lane utilization is `PERF_LANE_OPS` over 4 x `PERF_CYCLES`, and counting
butterflies only, (`PERF_LANE_OPS` - `PERF_SCALE_OPS`) over 4 x
`PERF_CYCLES`.

| Figure | Result | Target | Measured by |
|---|---|---|---|
| period of back-to-back 2^12-point forward jobs, 4 lanes | 6,190 cycles | at most 7,000 | `make test`, case `perf_l4_o12` |
| one 2^12-point forward job alone, doorbell to status write, 4 lanes | 13,338 cycles | none (see known issues) | `make test`, case `perf_l4_o12` |
| compute span of one 2^12-point forward job, compute request to last write-back, 4 lanes | 6,198 cycles | none | `make test-agen` (`test-agen-perf`, job 24) |
| period of back-to-back 2^12-point forward jobs, 2 lanes | 12,325 cycles | none | `make test`, case `perf_l2_o12` |
| 2^20-point forward four-step job alone, 4 lanes, `LOG_ONCHIP` 12, `FIELD_W` 32 | 2,923,474 cycles, lane utilization 98.6%, butterflies only 89.7% | at least 85% | `make test`, case `fs_perf_2p20` |
| the same job at `FIELD_W` 256 | 2,923,587 cycles, lane utilization 98.6%, butterflies only 89.7% | at least 85% | `make test-long-2p20-w256` |
| 2^21-point inverse coset job, then a forward coset round trip in place, 4 lanes, `LOG_ONCHIP` 12, `FIELD_W` 32 | 6,625,829 and 6,622,440 cycles, DONE, sampled outputs equal to direct evaluation, the round trip returns the input | none | `make test-long-2p21-coset` |
| 2^20-point inverse coset four-step job alone, 4 lanes, `LOG_ONCHIP` 12, `FIELD_W` 32 | 3,187,544 cycles, lane utilization 98.7%, butterflies only 82.2% | none | `make test-long-2p20-coset-perf` |
| bit-reversal pass, `LOG_ONCHIP` 12, 2^14 elements, write responses after 150 cycles | 5,032 cycles per 2^12 elements (5,517 with 20% ready stalls) | none | `make test-reversal` (`test-reversal-rate`) |
| 2^24-point forward four-step job after an N=2 job, 4 lanes, `LOG_ONCHIP` 12, `FIELD_W` 64 | 63,839,265 cycles from the `RING_HEAD` write to the status, DONE, six sampled outputs equal to direct evaluation | none | `make test-long-2p24-w64` |
| twiddle stage tables of a 2^12-point job | 4,352 cycles | fits under the compute of the previous job | `make test-twiddle` |
| factor table of one column batch, `LOG_ONCHIP` 12, with or without coset | 4,269 cycles | under the 4,608 cycles of the batch's stages at 4 lanes | `make test-twiddle` |
| multiplier latency | 34 cycles | at most 36 | `make test-mul` |
| multiplier, 256 bits, slow corner, 3,125 ps | worst setup slack +140.4 ps, 212,574 cells, 33,236 um^2 | no negative slack | `make synth-mul` |
| lane, 256 bits, slow corner, 3,125 ps | worst setup slack -1.5 ps, 278,693 cells, 43,693 um^2 | no negative slack | `make synth-lane` |
| full design, 4 lanes, 2^12 scratchpad, slow corner, 3,125 ps | worst setup slack +42.9 ps, total negative slack 0, 1,507,745 cells, 375,441 um^2 | no negative slack | `make synth` |
| line and branch coverage of `rtl/` | 99.2% lines, 98.6% branches | at least 90% | `make coverage` |
| top-level cases | 130 passed, 0 failed | all pass | `make test` |
| deliberate test bugs (44 rows of `mutants/table.csv`) | 42 killed, 2 survived and waived with their reasons in `mutants/waivers.csv` | every row killed, at most two waived | `make mutants` |
| proofs | 7 passed (2 unbounded, 5 bounded at depths 8 to 28), 1 not decided (`mul.full`) | every proof passes | `make formal` |

Synthesis slacks are by ideal clocks, before any repair, as the synthesis
script reports them. The worst path of the full design runs from the APB
address to the read data, with the ports' input and output delays of the
constraints. The synthesis tool's own estimate of the layout meets the
clock with 79 ps to spare. The proofs and their depths are listed in
[doc/formal.rst](doc/formal.rst), and the coverage per file in
[doc/test_plan.rst](doc/test_plan.rst).

## Known issues

- A lone 2^12-point forward job takes 13,338 cycles from doorbell to status
  write, so it does not complete within 7,000 cycles. The target is met as
  the period of back-to-back jobs (6,190 cycles). A lone job must cross the
  bus twice and build its tables first.
- One lane synthesized alone misses 320 MHz at the slow corner by 1.5 ps
  (ideal clocks) in a 64-bit stage of its multiplier's carry-propagate
  add (`make synth-lane`), although the full design, which holds four such
  lanes, now meets the clock (`make synth`, +42.9 ps) and the multiplier
  alone meets it (`make synth-mul`, +140.4 ps). The previous revision of
  the full design missed by 112.5 ps in those adds, with the same
  multiplier and lane. The tool's results for these adds vary by tens of
  picoseconds with the rest of the design, so the margin is thin.
- `make pnr` (layout of the units, equivalence of the routed netlists,
  gate-level simulation from X) is not written. Hold timing has not been
  checked.
- `make test-long-2p24` (256 bits, with the inverse round trip) has not
  been run. It needs about 120 million simulated cycles, an estimated 5 to
  10 hours. `make test-long-2p24-w64`, which runs the forward job at a
  64-bit field, took about an hour of simulation. The three-pass
  sequencing that these runs use passes at smaller sizes in every CI run
  (`fs_o4_w16_l1`, `fs_o5_w32_l2`, `fs_o6_w16_l4`, `fs_o7_w16_l4`,
  `fs_o8_w32_l1`, `fs_o9_w64_l2`, `fs_o10_w32_l4_3p`).
- The factor table of a column batch takes longer than the batch's stages
  with four lanes below `LOG_ONCHIP` 12, so smaller builds wait for factors
  in column passes. No target applies there.
- When two bursts of one four-step job fail, the error reported is the one
  whose transfer request completes first, not necessarily the one whose
  error response arrived first as the specification states. No case has two
  failing bursts in one job.
- The sequencer proofs (`seq.owners`, `seq.any_slot`) generate resident
  jobs only, so the four-step controller is checked by simulation alone.
- The proof of the whole multiplier at 16 bits (`mul.full`) is not decided
  by the solver, because it has to show that the Karatsuba product equals
  the product. `make formal` runs it with a 300-second limit and reports it
  as a known failure. The reduction stage, which holds the rounding carry,
  is proved (`mul.reduce`), and the whole multiplier is checked by
  simulation at 16, 32, 64 and 256 bits.
- The read DMA never holds `o_axi_rready` low, so the cover point for a
  read data stall can never be hit. It is listed in
  `dv/coverage/known_misses.txt`.
- No case can show that the sequencer's check that keeps the writes of two
  jobs to one destination in order works. A copy of the design without the
  check passed `same_dst_order`, `mixed_stream` and `write_error_chain`,
  because the testbench memory applies writes in the order of their data
  beats, which the write DMA issues in job order.
- The write DMA keeps at most three stores open, because the four-step
  controller counts stores in flight in two bits. A fourth open store would
  shorten the bit-reversal pass by about 9% at 150-cycle write responses.
- A 2^24-point job in layout 0 or with coset has not been simulated. The
  largest layout 0 job simulated has 2^16 points (`fs_sweep_o9_w32_l4`),
  and the largest coset job 2^21 points (`make test-long-2p21-coset`).
- `rtl/seq/bnt_seq.sv` holds about 700 lines of logic, above the 600 that
  a file should keep to.
- The twiddle unit keeps a root-squaring branch for tables of more than
  2^LOG_ONCHIP entries, which the sequencer no longer requests because
  four-step passes square their root with `pre_squares`. It is listed as
  uncovered in the test plan.
- Only a subset of the cases runs under Verilator (`make test-verilator`
  and the coverage list). The FIFO at a depth of 16 is checked in
  simulation only, because its proof did not finish. Toggle coverage is
  not gated.
