# Bandoneon-NTT

Bandoneon-NTT holds two blocks of a proving ASIC, both for ASAP7 at
320 MHz. The NTT engine computes number-theoretic transforms over the
BLS12-381 scalar field. The MSM engine computes multi-scalar
multiplications on the BLS12-381 G1 curve and is described under
[MSM engine](#msm-engine). Both are at release 1.0. The two blocks share the
Montgomery multiplier, the RAM wrapper, the bus models and the form of
their registers, descriptor rings and status words.

The NTT engine is a number-theoretic transform engine over the BLS12-381
scalar field. Software queues job descriptors in a ring
in memory. The engine fetches them over its AXI4 master, transforms the
data in an on-chip scratchpad with up to four butterfly lanes, each built
around a fully pipelined 256-bit Montgomery multiplier, and writes the
result and a status word back to memory. Transforms larger than the
scratchpad run as four-step transforms through memory. The target is ASAP7
at 320 MHz.

The NTT engine is at release 1.0. Every feature below is in the RTL and
tested at the top level, the figures of the measured results were taken
on the release RTL unless a row says otherwise, and the checks that are
not met are listed under known issues.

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

## NTT engine features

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
- Every input is checked. An element not below the modulus is reported
  with its index and never reduced, and a root whose half power is not -1
  is rejected before anything is written.
- Montgomery multiplier with three Karatsuba levels, CSD constant products
  for Q and P, one product per cycle at a fixed latency of 34 cycles.
- Eight-bank scratchpad with XOR-swizzled addressing, conflict free for
  every stage, every DMA beat, bit-reversed loads and column tiles.
- AXI4 master with 32 read IDs, out-of-order and interleaved read data,
  4 KiB burst splitting, strided tiles and per-job error reporting, which
  names the burst whose error response arrived first.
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

## MSM engine

The MSM engine (`bnt_msm_top`) computes S = s_0 P_0 + ... + s_(N-1)
P_(N-1) on the BLS12-381 G1 curve with Pippenger's bucket method. It has
the NTT engine's ports, and the same kind of descriptor ring, status word
and interrupt. A job runs in passes of `WINDOWS_PER_PASS` windows. Each
pass streams every scalar and point from memory through the loader, which
checks them, and the recoder, which turns each scalar into signed digits,
and the scheduler issues one bucket accumulation a cycle into a fully
pipelined complete point adder, with at most one addition in flight per
bucket. After each pass the reducer turns the buckets into window results
by segmented running sums, and after the last pass it combines them by
doubling. The result and then the status word are written to memory.

The MSM engine is at release 1.0. Every feature below is in the RTL and
tested at the top level, and its figures were taken on the RTL of this
tree unless a row says otherwise. One sign-off target is missed and
listed under known issues: the routed netlist of the reduced top level is
not proved equal to its RTL, so `make pnr` fails. The full-width top level meets
320 MHz in synthesis by 20.3 ps, a margin that has moved by about 200 ps
with changes elsewhere in the block (see known issues).

```
        APB                             AXI4 master, 512 bits
         |                      AR, R |                    | AW, W, B
   +-----v-----+  +-----------+   +---v--------------------v--+
   |  msm_csr  |<>| msm_queue |<->|          msm_dma          |
   +-----+-----+  +-----+-----+   +---+--------------------^--+
         |              | jobs        | chunk beats        | result
       o_irq      +-----v-----+   +---v--------+           |
                  | msm_ctrl  |-->| msm_loader |           |
                  | passes,   |   | 8 slots,   |           |
                  | errors    |   | checks     |           |
                  +--+-----+--+   +---+--------+           |
                     |     |          | points, scalars    |
                     |     |      +---v---------+          |
                     |     |      | msm_recoder |          |
                     |     |      +---+---------+          |
                     |     |          | digits             |
                     |     |      +---v---------+   +-------------+
                     |     +----->| msm_sched   |<->| msm_buckets |
                     |            | busy, retry |   | K x M points|
                     |            +---+-----^---+   +------^------+
                     |                |     |              |
               +-----v-------+    +---v-----+---+          |
               | msm_reduce  |<-->| msm_padd    |          |
               | running sums|    | 12 mont_mul |          |
               | combination |----+-------------+----------+
               +-------------+
```

- Complete projective addition for a = 0 curves (Renes, Costello and
  Batina, Algorithm 7) on twelve Montgomery multipliers in two levels of
  six, one addition a cycle at a fixed latency of 89 cycles. P + P,
  P + (-P) and the identity need no special case.
- Montgomery multiplier extended to 384 bits: Karatsuba 384, 192, 96 and
  48 bits, CSD constant products with 120 and 111 rows, one product a cycle
  at a latency of 40 cycles. The NTT engine's build keeps its latency of 34.
- Signed-digit recoding with digits from -(2^(c-1) - 1) to 2^(c-1), so a
  window has 2^(c-1) buckets and a negative digit adds -P.
- Bucket RAM of K x M points through the RAM wrapper, with an empty bitmap
  so that a pass starts without clearing the RAM. A busy bitmap and a retry
  queue keep one accumulation in flight per bucket, and a colliding item is
  queued in the same cycle as the queue's head issues.
- Segmented running sums with a second level over the segments, and Horner
  combination of the window results.
- Chunks of 16 points and scalars read on a pool of 31 read IDs, split at
  4 KiB, returned out of order and released in index order. Every point and
  scalar is checked, and the lowest offending index is reported.
- Parameters: `FIELD_W` and `MODULUS` (tested at 64 bits on a test curve
  and at 384 bits on BLS12-381), `CURVE_B`, `SCALAR_MODULUS`, `WINDOW_BITS`
  (4 to 12), `WINDOWS_PER_PASS` (1 to 4) and `REDUCE_SEGMENTS` (1 to 32,
  at most 2^(`WINDOW_BITS`-1), checked at elaboration).

The interface is specified in [doc/msm_interface.rst](doc/msm_interface.rst),
the units in [doc/msm_architecture.rst](doc/msm_architecture.rst) and the
test plan in [doc/msm_test_plan.rst](doc/msm_test_plan.rst). The review
findings are in the MSM section of
[doc/design_review.rst](doc/design_review.rst). Software uses the register
header `sw/bnt_msm_regs.h`.

## Building and testing

```
make check
```

This is the command that CI runs (`.ci/run`, which also installs the
Python packages it needs). It starts `lint`, `elab`, `test`, `formal`,
`formal-sim`, `coverage` and `mutants` at once. Each top-level target,
the mutant runs and each engine's coverage take pools of half of the cores
(`TOP_JOBS`, `MUTANT_JOBS`, `COVERAGE_JOBS`). The pools and the longest
steps are started first, and each pool starts its longest runs first. The
tools behind each target, with their versions, are listed in
[tools/README.rst](tools/README.rst).

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang, each waiver with its reason in `dv/lint` or beside the unit's make include, the register headers, and the RTL's formatting against Verible with the options in `dv/lint/verible_format.flags` (`make format` applies them); for the MSM engine the top level at the narrow build and each unit at 384 bits under Verilator, and the top level at both builds under slang |
| `elab` | design rule check of the whole design in synthesis, for the NTT engine and for the MSM engine at its default and narrow builds and unit by unit |
| `test` | model self-checks, unit testbenches (the address generator also with the RAMs in the register-file macro models, `test-agen-macros`, and the macro models alone, `test-macros`), top-level cases except `RELEASE_CASES` (the `macros_*` cases with the macro models); for the MSM engine the model's tests, the unit benches of the multiplier at 384 and 64 bits, the point adder, the DMA and loader, the recoder, the scheduler and the reducer, and the top-level cases of `dv/msm/tests/cases` at `FIELD_W` 64 (`test-msm-top`), and one short BLS12-381 case at `FIELD_W` 384 (`test-msm-top-384-ci`, case `w384/bls_ci_n2`) |
| `test-verilator` | a subset of the top-level cases under Verilator, on the coverage builds |
| `coverage` | line and branch coverage under Verilator of both engines (`coverage-ntt`, `coverage-msm`), and each test plan's cover points |
| `formal` | SymbiYosys proofs except `seq.owners` |
| `formal-sim` | the proofs' properties as concurrent assertions in simulation |
| `mutants` | deliberate test bugs from `mutants/table.csv` and `mutants/directed.csv`, each in a copy of the tree against the one bench, case or equivalence proof named in its row |

Some checks take too long for every CI run. They are run before a release
and their figures are recorded below.

| Target | What it runs |
|---|---|
| `test-release` | the seven four-step cases of the full build listed in `RELEASE_CASES` |
| `formal-long` | the sequencer proof in slot order (`seq.owners`) |
| `synth` | synthesis and timing of both engines at full size, `synth-ntt` and `synth-msm` |
| `synth-ntt`, `synth-mul`, `synth-lane`, `synth-reduced` | synthesis and timing of the NTT engine, its multiplier, its lane and its reduced top level at the ASAP7 slow corner, 320 MHz |
| `pnr` | the release check of the layouts: every block of the tables under [Layout](#layout) synthesized, laid out and judged at the ASAP7 WC and BC corners (`pnr-report`), each routed netlist proved equal to its RTL (`equiv`), and the gate-level cases of both reduced top levels on their synthesized and routed netlists (`gls-synth`, `gls-msm-synth`, `gls`, `gls-msm`); every step runs, and the target fails if any of them failed |
| `pnr-BLOCK` | synthesis and layout of one block, judged on its reports (`pnr-report` and `pnr-report-msm` judge the blocks already laid out) |
| `equiv`, `equiv-BLOCK` | proof that each routed block equals its RTL, with the RAM macros compared at their pins |
| `gls` | the cases of `dv/tests/cases/gls` on the routed netlist of the reduced top level, from X and without delays, with the control outputs checked for X at every exit from reset |
| `gls-synth` | the same cases on the synthesized netlist of the reduced top level |
| `mutants-seek` | the narrowest bench or case that kills each row drawn without a test |
| `synth-mul-384` | synthesis and timing of the multiplier at 384 bits, slow corner, 320 MHz |
| `synth-msm-padd` | synthesis and timing of the point adder's logic outside its multipliers at 384 bits |
| `synth-msm` | synthesis and timing of the MSM engine's top level at full width, its RAMs in register-file macros, with the 384-bit multiplier synthesized once and bound as a timed block |
| `synth-msm-reduced`, `gls-msm-synth`, `gls-msm` | synthesis of the MSM engine's reduced top level with its layout settings, and the cases of `dv/msm/tests/cases/gls` on that netlist and on the routed one, from X and without delays, with the control outputs checked for X at every exit from reset |
| `test-msm-top-verilator` | five MSM top-level cases under Verilator at `FIELD_W` 64 |
| `test-msm-top-384` | the MSM engine's top-level cases at 384 bits on BLS12-381 (`dv/msm/tests/cases/w384`), of which `test-msm-top-384-ci` runs `bls_ci_n2` in CI |
| `test-msm-perf`, `test-msm-perf-4096`, `test-msm-perf-2p16` | MSM jobs of 2,048 to 65,536 points with 150-cycle reads and 20% ready stalls, with the performance counters; `test-msm-perf-2p16` fails when the adder utilization is below 85% |

The long runs fill their sources from a seed in the testbench, so no script
holds the vectors. Sampled outputs are compared with direct evaluation of
the transform, and round trips with the seeded source. They run in the
simulator, or with `LONG_SIM=verilator` on a threaded Verilator build of
the same testbench. The two halves of `test-long-2p24-coset-l0-w64` each
have their own output folder and can run at once, on `LONG_THREADS`
threads each (2 unless given).

| Target | What it runs |
|---|---|
| `test-long-2p24` | at 256 bits, an N=2 job, a 2^24-point forward job and the inverse job in place with the round trip |
| `test-long-2p24-w64` | the same N=2 and 2^24-point forward jobs at 64 bits |
| `test-long-2p24-coset-l0-w64` | at 64 bits, a 2^24-point inverse coset job in natural layout and the forward coset job in place with the round trip |
| `test-long-2p24-coset-l0-w64-inverse` | the inverse job of `test-long-2p24-coset-l0-w64` alone, with every output compared to the inverse coset transform of the seeded source computed by `dv/model/ntt_inverse.c` |
| `test-long-2p24-coset-l0-w64-forward` | the forward coset job of that run in place, on a destination loaded with the same computed inverse, with the round trip |
| `test-long-2p16-coset-l0-w64` | the same jobs at 2^16 points with `LOG_ONCHIP` 8 |
| `test-long-3pass` | three-pass jobs at `LOG_ONCHIP` 11 (forward, natural layout, coset, each with the round trip) and 12 (natural layout, coset) at 32 bits |
| `test-long-2p20-w256` | the 2^20-point forward job of the lane utilization target at 256 bits, with the performance counters |
| `test-long-2p21-coset` | at 32 bits, a 2^21-point inverse coset job and the forward coset round trip in place |
| `test-long-2p20-coset-perf` | at 32 bits, a 2^20-point inverse coset job alone, with the performance counters |

## Layout

The full design with four lanes and a 2^12-element scratchpad holds about
1.5 million cells, far more than one layout run takes, so `make pnr` lays
out the top level at a reduced size and the units one by one. The
settings of each block are in `syn/pnr/BLOCK/config.mk`, and its
constraints in `syn/*.sdc`.

| Block | Parameters |
|---|---|
| `bnt_mont_mul` | `FIELD_W` 256 |
| `bnt_lane` | `FIELD_W` 256 |
| `bnt_twiddle` | `LANES` 1, `LOG_ONCHIP` 8, `FIELD_W` 256, 36 register-file macros, hold repaired to a margin of 20 ps |
| `bnt_dma_rd`, `bnt_dma_wr` | `LOG_ONCHIP` 12, `FIELD_W` 256 |
| `bnt_csr`, `bnt_cmd_queue`, `bnt_seq` | the full build, `LANES` 4, `LOG_ONCHIP` 12, `FIELD_W` 256 |
| `bnt_agen` | the full build, core sized by its 11,004 ports, second hold repair |
| `bnt_top`, reduced | `LANES` 1, `LOG_ONCHIP` 10, `FIELD_W` 64, modulus 0x7ffffff900000001, scratchpad and twiddle RAMs in 32 register-file macros placed by `syn/pnr/bnt_top/macro_place.tcl`, hold repaired to a margin of 20 ps |

The reduced top level keeps every unit and its scratchpad banks in macros,
with one lane and a 64-bit field so that it lays out in minutes. Every
unit is also laid out on its own at the full build, except the
scratchpad, whose 2^12-element buffers would take 256 register-file
macros and which is laid out in the reduced top level alone, and the
twiddle unit, which is laid out at one lane and `LOG_ONCHIP` 8. Setup is
checked with a clock uncertainty of 60 ps and hold with 20 ps. A block
passes `make pnr-BLOCK` when its setup and hold slacks are not negative
at either corner, the router reports no violation and every net is
routed. `make pnr` also requires each routed netlist to be proved equal to
its RTL and the gate-level cases of both reduced top levels to pass. The reset input is a false path before placement,
because resets are left unbuffered until clock tree synthesis.

The 32 macros of the reduced top level are placed by a script in four
columns, with their pins facing the standard cells. The 128x64 register
file has its M4 supply rails 0.048 um inside its pin edge, so a via from M5
onto a pin, or onto a wire run inward from it, breaks the M4 spacing to
those rails. The script therefore places every pin column halfway between
two M5 tracks, clear of the M5 straps, and blocks M5 over it, so that the
pins are reached on M4 from outside the macro. Under the automatic macro
placement the router left 5,101 violations, 5,042 of them within 0.5 um
of a pin edge and 4,839 on the 15 macros whose pins lay within 0.011 um of
an M5 track. The 64x64 register file of the twiddle unit has its rails
0.096 um inside the edge and routes clean under the automatic placement.

The MSM engine's point adder holds twelve 384-bit multipliers, several
million cells, so its top level is laid out at a reduced size and its
units one by one, from the same kind of config and SDC. Every unit is
laid out on its own, the point adder as its 384-bit multiplier
(`bnt_mont_mul_384`) and its logic outside the multipliers
(`bnt_msm_padd_steps`). The reduced top level keeps every unit, with windows chosen so that the bucket RAM and the
reducer's chain RAMs A and B still exceed 4,096 bits and map to macros,
while chain RAM C and the window RAM stay in flip-flops at that size. Its
macros are placed in columns by the rule of the NTT engine's reduced top
level, through the shared script `syn/pnr/macro_columns.tcl`. Several MSM
units take their inputs straight into registers or RAM write pins, and
the flow's hold repair stops at a fifth of the instances in buffers, so
`syn/pnr/hold_repair.tcl` repairs hold a second time after clock tree
synthesis.

| Block | Parameters |
|---|---|
| `bnt_msm_top`, reduced | `FIELD_W` 64 on the test curve (q 0x3fffffffffffffc7, `CURVE_B` 2), `SCALAR_MODULUS` 0xfff1, `WINDOW_BITS` 5, `WINDOWS_PER_PASS` 2, `REDUCE_SEGMENTS` 16, 36 register-file macros placed by `syn/pnr/bnt_msm_top/macro_place.tcl`, hold repaired to a margin of 20 ps |
| `bnt_mont_mul_384` | `bnt_mont_mul` at `FIELD_W` 384, `MODULUS` the BLS12-381 base field, `LATENCY` 40, hold repaired to a margin of 20 ps |
| `bnt_msm_padd_steps` | the point adder without its twelve multipliers, `FIELD_W` 384, core sized by its 17,318 ports, hold repaired to 20 ps and a second time, setup repaired to a margin of 150 ps |
| `bnt_msm_csr`, `bnt_msm_queue`, `bnt_msm_recoder` | the full build |
| `bnt_msm_ctrl`, `bnt_msm_dma` | `FIELD_W` 384, cores sized by their ports, second hold repair |
| `bnt_msm_loader` | `FIELD_W` 384, 20 macros placed by its `macro_place.tcl`, hold repaired to 20 ps and a second time |
| `bnt_msm_sched` | `FIELD_W` 384, `WINDOW_BITS` 10, `WINDOWS_PER_PASS` 4, 34 macros, hold repaired to 20 ps and a second time |
| `bnt_msm_buckets` | `FIELD_W` 384, `WINDOW_BITS` 6, `WINDOWS_PER_PASS` 2 (64 points in 18 macros, where 2,048 points would take 288), second hold repair |
| `bnt_msm_reduce` | the full build, 106 macros, hold repaired to 20 ps and a second time |

## Measured results

Each figure names the make target that measured it. Cycle counts come
from the top-level cases, which run with a read latency of 150 cycles and
ready signals withheld on a random 20% of cycles where the case says so.
Lane utilization is `PERF_LANE_OPS` over 4 x `PERF_CYCLES`, and counting
butterflies only, (`PERF_LANE_OPS` - `PERF_SCALE_OPS`) over 4 x
`PERF_CYCLES`. Rows marked (p) were measured on the RTL before release
1.0 and not run again on it, because they take hours. The release RTL
differs from that RTL by the first error reporting, the carry-select adds
of the multiplier, the resets of control registers, the splits of four
modules and the twiddle index mask of one-lane builds. Rows marked (m)
were measured on the release RTL before the multiplier was extended to
384 bits. That change forms each Karatsuba leaf operand as one sum of
operand digits and pads the 256-bit build to its unchanged latency of 34
cycles. The rows without a mark were measured after it. The rows still
marked (m) were not run again. The 2^24-point runs take hours, and the
three-pass runs were left for lack of time. Where a row was run again
after the change, its cycle counts and outcomes stayed the same, while
the synthesis and layout figures moved by up to 2.7% in cells and 178 ps
in setup slack. The test plan lists each change with its run's wall time.
The command queue was changed after that, so that jobs behind a failed
status write keep their outcomes and a descriptor fetch not yet taken is
withdrawn when the queue is disabled. The rows marked (m) or (p) also
predate that change. The other rows were measured on it, except those of
units that the change leaves untouched: the multiplier, the lane, the
twiddle unit, the DMAs and the sequencer proof in slot order.

| Figure | Result | Target | Measured by |
|---|---|---|---|
| period of back-to-back 2^12-point forward jobs, 4 lanes | 6,190 cycles | at most 7,000 | `make test`, case `perf_l4_o12` |
| one 2^12-point forward job alone, doorbell to status write, 4 lanes | 13,338 cycles in the case, 13,294 to 13,365 over 26 memory stall seeds | none (see known issues) | `make test`, case `perf_l4_o12`; the seeds as the test plan's section Performance cases gives |
| period of back-to-back 2^12-point forward jobs, 2 lanes | 12,328 cycles | none | `make test`, case `perf_l2_o12` |
| 2^20-point forward four-step job alone, 4 lanes, `LOG_ONCHIP` 12, `FIELD_W` 32 | 2,923,470 cycles, lane utilization 98.6%, butterflies only 89.7% | at least 85%, which the case checks | `make test`, case `fs_perf_2p20` |
| the same job at `FIELD_W` 256 | 2,923,585 cycles, lane utilization 98.6%, butterflies only 89.7% | at least 85% | `make test-long-2p20-w256` |
| 2^20-point inverse coset four-step job alone, `FIELD_W` 32 | 3,187,543 cycles, lane utilization 98.7%, butterflies only 82.2% | none | `make test-long-2p20-coset-perf` |
| three-pass jobs at `LOG_ONCHIP` 11 and 12, `FIELD_W` 32 (m) | 5 passed, 0 failed; 2^20 points: 3.8 to 5.0 million cycles a job, 2^22 points: 16.5 million (coset) and 20.0 million (natural layout) | none | `make test-long-3pass` |
| 2^16-point inverse coset job in natural layout and its round trip, `FIELD_W` 64 | 424,553 and 424,530 cycles, passed | none | `make test-long-2p16-coset-l0-w64` |
| 2^21-point inverse coset job, then a forward coset round trip in place, `FIELD_W` 32 | 6,625,829 and 6,622,440 cycles, DONE, sampled outputs equal to direct evaluation, the round trip returns the input | none | `make test-long-2p21-coset` |
| 2^24-point forward four-step job after an N=2 job, `FIELD_W` 64 (m) | 63,838,018 cycles, DONE, six sampled outputs equal to direct evaluation | none | `make test-long-2p24-w64` |
| 2^24-point inverse coset job in natural layout, `FIELD_W` 64 (m) | 86,378,426 cycles, DONE, all 2^24 outputs equal to the independent inverse transform, six sampled outputs equal to direct evaluation | none | `make test-long-2p24-coset-l0-w64-inverse` |
| 2^24-point forward coset job in natural layout in place, on the independent inverse transform of the seeded source, `FIELD_W` 64 (m) | 86,371,210 cycles, DONE, the round trip returns all 2^24 elements of the seeded source | none | `make test-long-2p24-coset-l0-w64-forward` |
| 2^24-point forward job at `FIELD_W` 256 (p) | stopped at 41 million of about 128 million cycles, after the N=2 job passed | none | `make test-long-2p24` |
| bit-reversal pass, `LOG_ONCHIP` 12, 2^14 elements, write responses after 150 cycles | 5,032 cycles per 2^12 elements (5,517 with 20% ready stalls) | none | `make test-reversal` (`test-reversal-rate`) |
| twiddle stage tables of a 2^12-point job | 4,352 to 4,390 cycles over 4 builds, and a build above 6,144 cycles fails the case | at most 6,144 cycles, the compute of a 2^12-point job at 4 lanes (12 stages of 2,048 butterflies) | `make test-twiddle` |
| factor table of one column batch, `LOG_ONCHIP` 12, with or without coset | 4,269 cycles | under the 4,608 cycles of the batch's stages at 4 lanes | `make test-twiddle` |
| multiplier latency | 34 cycles for every product at 16, 32, 64 and 256 bits, and a product above 36 fails the case | at most 36 | `make test-mul` |
| multiplier, 256 bits, slow corner, 3,125 ps | worst setup slack +671.6 ps, 232,640 cells, 36,450.3 um^2 | no negative slack | `make synth-mul` |
| lane, 256 bits, slow corner, 3,125 ps | worst setup slack +711.3 ps, 297,966 cells, 46,697 um^2 | no negative slack | `make synth-lane` |
| full design, 4 lanes, 2^12 scratchpad, slow corner, 3,125 ps | worst setup slack +136.7 ps, total negative slack 0, 1,578,711 cells, 387,086 um^2, 516 register-file macros | no negative slack | `make synth` (`synth-ntt`) |
| multiplier, routed | setup +1,039.8 ps (WC) and +1,866.9 ps (BC), hold +3.0 ps (BC) and +29.4 ps (WC), 258,685 cells, 72,812 um^2 core at 53.2%, no router violation, every net routed | no negative setup or hold slack at WC or BC, no router violation, every net routed | `make pnr-bnt_mont_mul` |
| lane, routed | setup +1,010.4 ps (WC) and +1,656.5 ps (BC), hold +0.18 ps (BC) and +13.2 ps (WC), 331,848 cells, 93,300 um^2 core at 53.4%, no router violation, every net routed | as above | `make pnr-bnt_lane` |
| twiddle unit, routed | setup +767.8 ps (WC) and +1,484.7 ps (BC), hold +8.0 ps (BC) and +40.8 ps (WC), 318,658 cells, 135,332 um^2 core, no router violation, every net routed | as above | `make pnr-bnt_twiddle` |
| read DMA, routed | setup +870.5 ps (WC) and +1,077.4 ps (BC), hold +14.7 ps (BC) and +22.2 ps (WC), 17,644 cells, no router violation, every net routed | as above | `make pnr-bnt_dma_rd` |
| write DMA, routed | setup +857.8 ps (WC) and +1,061.2 ps (BC), hold +10.7 ps (BC) and +32.2 ps (WC), 18,751 cells, no router violation, every net routed | as above | `make pnr-bnt_dma_wr` |
| reduced top level, routed | setup +368.4 ps (WC) and +783.3 ps (BC), hold +14.4 ps (BC) and +43.8 ps (WC), 206,559 cells, 112,525 um^2 core at 33.5%, no router violation, every net routed | as above | `make pnr-bnt_top` |
| register block, command queue, sequencer and address generator, full build, routed | setup +96.1 to +838.0 ps (WC) and +887.0 to +1,101.3 ps (BC), hold +7.8 to +18.6 ps (BC) and +21.1 to +50.5 ps (WC), 4,528 to 50,719 cells, no router violation, every net routed (each block in the test plan) | as above | `make pnr-bnt_csr`, `pnr-bnt_cmd_queue`, `pnr-bnt_seq`, `pnr-bnt_agen` |
| equivalence of routed netlists with their RTL | 10 of 10 blocks proved: multiplier (113 s), lane (106 s), twiddle unit (176 s), read DMA (4 s), write DMA (4 s), register block (2 s), command queue (3 s), sequencer (9 s), address generator (3 s), reduced top level (69 s); the write DMA, command queue, sequencer, address generator and reduced top level with unknown RTL values as don't care | every block proved | `make pnr` (`equiv`), or `make equiv-BLOCK` |
| gate-level cases, routed reduced top level, from X | 4 passed, 0 failed | all pass | `make pnr` (`gls`) |
| gate-level cases, synthesized reduced top level, from X | 4 passed, 0 failed | all pass | `make pnr` (`gls-synth`) |
| line and branch coverage of the NTT engine's RTL | 99.3% lines (2,581 of 2,598), 98.7% branches (1,108 of 1,123) | at least 90% | `make coverage` (`coverage-ntt`) |
| top-level cases | 150 passed, 0 failed in `make test`; 7 passed, 0 failed in `make test-release` | all pass | `make test`, `make test-release` |
| deliberate test bugs of the NTT engine (90 rows of `mutants/table.csv`, rows 3, 71 and 98 having left with their lines as `mutants/left.csv` records, and 3 of `mutants/directed.csv`) | 84 killed (the three directed rows among them), 5 proved equivalent, 2 survived and waived, 2 unresolved and listed in `mutants/unresolved.csv` (rows 62 and 64, whose proofs are not decided) | every row killed or proved equivalent, at most two waived | `make mutants` |
| proofs of both engines | 26 passed: 17 unbounded (the FIFO at depths 3, 4 and 16, six parts of the multiplier, the MSM scheduler at retry queues of 3, 4 and 8, the MSM reducer at four builds, the MSM loader's release order), 7 bounded at depths 8 to 36 (the MSM loader's lowest offender at 16, the command queue with failed status writes at 28), and cover searches for the reach of those two bounded proofs | every proof passes | `make formal` |
| sequencer proof in slot order (`seq.owners`) | passed, bounded at depth 20, 203 s | passes | `make formal-long` |
| time of `.ci/run` in a clean clone with an empty `HOME`, 8 cores, both engines | 30 min 7 s, passed, beside the last proofs and gate-level runs of `make pnr` (16 min 28 s on the tree before, beside one proof) | about half an hour | `.ci/run` |

The MSM engine's figures below were measured on the RTL of this tree,
except the rows marked (t). Those were measured on an earlier RTL of this
revision, before some of the timing changes of the register block,
descriptor queue and loader or before the split of the reducer's chains,
and also before the descriptor queue was changed to keep the word of a
failed status write and to drop a fetch not taken when it is disabled.
They were not run again for lack of time.
Adder utilization is `PERF_ADDS` over `PERF_CYCLES` of a job alone, and the
accumulation issue rate `PERF_ACC_ADDS` over `PERF_ACC_CYCLES`. The
performance runs use a build of `FIELD_W` 64 on the test curve with
`SCALAR_MODULUS` r and the default windows (`WINDOW_BITS` 10,
`WINDOWS_PER_PASS` 4, `REDUCE_SEGMENTS` 16), which runs cycle for cycle like
the 384-bit build.

| Figure | Result | Target | Measured by |
|---|---|---|---|
| MSM job of 2^16 random points, 150-cycle reads, 20% ready stalls | 2,014,147 cycles, adder utilization 85.9% (1,729,439 additions), accumulation issue rate 87.5% (1,701,187 accumulations in 1,944,928 cycles) | at least 85% adder utilization | `make test-msm-perf-2p16` |
| MSM job of 4,096 random points, the same memory | 194,819 cycles, accumulation issue rate 84.7%, adder utilization 69.1% | none | `make test-msm-perf-4096` |
| reduction of one pass of four windows, default windows | 6,309 cycles; combination of the 26 window results 25,669 cycles | none | `make test-msm-reduce-c10k4s16r` |
| point adder | one addition a cycle, latency 89 cycles for every sum, results equal to the model (2,133 sums at 64 bits, 433 at 384 bits, 108 of them also against py_ecc), and a sum above 120 cycles fails the case | one a cycle, at most 120 cycles | `make test-msm-padd` |
| point adder logic outside its multipliers, 384 bits, slow corner, 3,125 ps | worst setup slack +27.95 ps, 227,072 cells, 32,091 um^2 | no negative slack | `make synth-msm-padd` |
| multiplier at 384 bits | latency 40 cycles (39 of logic), 3,115 products correct, and a product above 40 cycles fails the case | at most 40 cycles | `make test-mul` (`test-mul-384`) |
| multiplier, 384 bits, slow corner, 3,125 ps | worst setup slack +794.9 ps, 497,016 cells, 77,719.7 um^2 | no negative slack | `make synth-mul-384` |
| MSM top-level cases at `FIELD_W` 64 | 75 passed, 1 failed and listed in `dv/msm/known_failures.txt` (`read_ids_all_in_use`, see known issues) | all pass | `make test-msm-top` |
| MSM top-level cases at 384 bits on BLS12-381 | 7 passed, 0 failed (t); `bls_ci_n2` passed | all pass | `make test-msm-top-384`, `make test-msm-top-384-ci` |
| MSM top level, 384 bits, register-file macros, slow corner, 3,125 ps, the multipliers as a timed block | worst setup slack +20.3 ps, total negative slack 0, 192 endpoints within 100 ps, all in the reducer's first-level chain pick; 349,072 cells and 448 macros (300 of 128x64, 62 of 64x64, 86 of 32x46) outside the multipliers, 6,313,264 cells and 1,086,633 um^2 with them | no negative slack | `make synth-msm` |
| MSM reduced top level, routed | setup +289.0 ps (WC) and +754.2 ps (BC), hold +5.8 ps (BC) and +21.7 ps (WC), 561,306 cells, 252,856 um^2 core at 33.8%, no router violation, every net routed | no negative setup or hold slack at WC or BC, no router violation, every net routed | `make pnr-bnt_msm_top` |
| MSM multiplier at 384 bits, routed | setup +1,461.6 ps (WC) and +1,742.7 ps (BC), hold +13.4 ps (BC) and +32.9 ps (WC), 588,964 cells, 155,287 um^2 core at 55.3%, no router violation, every net routed | as above | `make pnr-bnt_mont_mul_384` |
| point adder's logic outside its multipliers, 384 bits, routed | setup +2.3 ps (WC) and +1,195.4 ps (BC), hold +11.7 ps (BC) and +38.9 ps (WC), 476,786 cells, 246,649 um^2 core at 22.3%, no router violation, every net routed | as above | `make pnr-bnt_msm_padd_steps` |
| MSM units, routed: register block, queue, controller, DMA, loader, recoder, scheduler, bucket RAM of 64 points, reducer | every target met: setup +210.5 to +1,512.2 ps (WC) and +808.6 to +1,858.5 ps (BC), hold +14.5 to +22.9 ps (BC) and +14.2 to +66.0 ps (WC), no router violation, every net routed (each block in the MSM test plan) | as above | `make pnr-BLOCK` |
| equivalence of the MSM engine's routed netlists with their RTL | 11 of 12 blocks proved: multiplier (955 s, beside `.ci/run`), the point adder's steps (142 s), the units in 1 to 24 s, the controller, DMA and loader with unknown RTL values as don't care; the reduced top level not proved, no answer after 2,643 s (see known issues), a failure | every block proved | `make pnr` (`equiv`), or `make equiv-BLOCK` |
| gate-level case of the MSM reduced top level, from X | synthesized netlist: 1 passed, 168 checks, every control output known at each of 3 exits from reset; routed netlist: 1 passed, 168 checks | all pass | `make pnr` (`gls-msm-synth`, `gls-msm`) |
| line and branch coverage of the MSM engine's RTL (`rtl/msm`) | 99.7% lines (1,190 of 1,194), 98.7% branches (521 of 528); every cover point bin hit except 5 known misses | at least 90% | `make coverage` (`coverage-msm`) |
| deliberate test bugs of the MSM engine (50 rows of `mutants/table.csv`: 104 to 136 without 131, which does not build, and 144 to 163 without 147 and 156, whose lines are gone, and rows d4 and d5 of `mutants/directed.csv`) | 44 killed (row 104 by the scheduler's width lint alone, d4 and d5 among them), 6 proved equivalent (107, 122, 127, 130 and 149 at narrow parameters, 163 on the synthesized view), 2 survived and waived (152, 154) | every row killed or proved equivalent, at most two waived | `make mutants` |

Synthesis slacks are by ideal clocks, before any repair, as the synthesis
script reports them. Layout slacks are after routing and extraction. The
proofs and their depths are listed in [doc/formal.rst](doc/formal.rst),
the coverage per file in [doc/test_plan.rst](doc/test_plan.rst), and the
long runs with their wall times in the test plan as well.

## Known issues

- A lone 2^12-point forward job takes 13,294 to 13,365 cycles from doorbell
  to status write over 26 seeds of the memory's random stalls, so it does
  not complete within 7,000 cycles. The target is met as
  the period of back-to-back jobs (6,190 cycles). A lone job must cross the
  bus twice and build its tables first.
- The 128x64 register file's own M4 supply rails lie 0.024 um from the
  inner ends of its pins, closer than the 0.072 um that M4 asks beside
  wide metal. The router reports no violation there, and the macro's cell
  is left empty in the GDS, so no check of the layout covers that spacing.
- Hold is checked with a clock uncertainty of 20 ps and setup with 60 ps.
  With 60 ps for both, tens of thousands of hold violations were left after
  hold repair had reached its buffer limit.
- The register-file macros have Liberty data for one corner only, so the
  BC corner times them with the WC data.
- The proofs of the write DMA and of the reduced top level take an unknown
  value in the RTL as don't care. In the write DMA one source is the unused
  arm of the store registers' data select, and the others were not traced.
  A fault planted in a copy of the reduced top level gave no answer from
  the equivalence checker within 1,200 s rather than a counterexample, so a
  real fault may first show as a time-out, which fails the target.
- The gate-level runs are simulated without delays, so they check neither
  setup nor hold. Their check for unknown values covers the control
  outputs, not the address and data payloads.
- No gate-level case of the NTT engine fails a status write or disables
  the queue while a descriptor fetch waits, so at gate level the kept
  status words and the withdrawn fetch are checked by the equivalence
  proof of the routed netlist alone.
- After a failed status write the reference model takes the job two ring
  entries behind it as already fetched, which holds for the memory timing
  of the cases that fail a status write but is not a rule of the
  specification.
- Status words kept after a failed status write keep `STATUS.BUSY` set, so
  the ring registers cannot be written until they have been written, and
  only a reset discards them when the ring's memory keeps failing.
- The time of `.ci/run` is measured outside it, and no step compares it
  with half an hour.
- The MSM engine's adder utilization is `PERF_ADDS` over `PERF_CYCLES`,
  both counters of the block. The cases check `PERF_ADDS` from below and
  `PERF_CYCLES` only for being nonzero, and the testbench's own job cycles
  are printed but not compared with them, so a cycle counter that counts
  short would raise the figure unseen.
- `make test-long-2p24` (256 bits) has not been run to its end. It takes
  five hours or more in the simulator and ran on the RTL before release
  1.0 (the row marked (p)). The 2^24-point coset round trip at 64 bits
  passed as its two halves, each run on its own, and
  `make test-long-2p24-coset-l0-w64`, which runs both jobs in one
  simulation, has not been run to its end.
- The factor table of a column batch takes longer than the batch's stages
  with four lanes below `LOG_ONCHIP` 12, so smaller builds wait for factors
  in column passes. No target applies there.
- The sequencer proofs (`seq.owners`, `seq.any_slot`) generate resident
  jobs only, so the four-step controller is checked by simulation alone.
  `seq.owners` takes longer than CI allows and runs under
  `make formal-long`, so CI proves buffer ownership with `seq.any_slot` at
  a depth of 16.
- The multiplier is proved at 16 bits as a chain of proofs joined at cut
  points, because the solver does not decide the whole multiplier in one
  proof. The Karatsuba identity and the linearity of the merge that join
  the chain are argued in [doc/formal.rst](doc/formal.rst), not checked by
  a solver, and the 256-bit multiplier is checked by simulation at 16, 32,
  64 and 256 bits. The multiplier harnesses read internal nets by name.
- The splits of the sequencer, the four-step controller, the write DMA and
  the twiddle unit into the modules of this release, and the resets added
  to control registers, were checked by the tests. Only the write DMA's
  split was proved equal to the module before it, and only at narrow
  parameters.
- The read DMA never holds `o_axi_rready` low, so the cover point for a
  read data stall can never be hit. It is listed in
  `dv/coverage/known_misses.txt`.
- The block issues every data write with AWID 0, so a memory that keeps
  same-ID writes in order cannot apply two jobs' writes to one destination
  out of order. `dst_overtake_wreorder` checks the ordering rule at the
  ports instead, and a copy of the design without the sequencer's check
  (directed row `d1` of `mutants/directed.csv`) fails it.
- The write DMA keeps at most three stores open, because the four-step
  controller counts stores in flight in two bits. A fourth open store would
  shorten the bit-reversal pass by about 9% at 150-cycle write responses.
- Rows 62 and 64 of `mutants/table.csv` are neither killed, proved
  equivalent nor waived. They are listed with their reasons in
  `mutants/unresolved.csv`. Neither fault can be seen at the ports under
  the rules that the units assert on their inputs, so no case kills them,
  and their proofs, now with wrappers that keep those rules, are not
  decided. A bounded search found no difference within 20 cycles of reset
  for row 62 and 19 cycles for row 64. On the changed command queue the
  proof of row 64 stayed undecided after 130 to 160 s in four runs, and
  pdr reached frame 35 of it in 900 s without an answer. Rows 29 and 83 are waived by reading
  the RTL, rows 49 and 95 are proved equivalent on the synthesized view at
  narrow parameters only, and row 33 is caught by the width check of
  `lint-narrow` alone.
- Rows 141 and 142 of `mutants/table.csv` are proved equivalent on the
  synthesized view only, because they change assertion code or its
  bookkeeping, and row 140 at one adder width. Row 163 was drawn on a
  continuation line of an assertion of the MSM register block, which the
  draw does not tell from logic, and is proved equivalent on the
  synthesized view only.
- No drawn row lies on the new logic of either descriptor queue, so rows
  d2 to d5 of `mutants/directed.csv` were placed there by hand. A fifth
  fault placed there, arming the NTT queue's resume without the enable
  low, survived and was not added, because the register block clears
  `CTRL.ENABLE` in the cycle after a queue error, which makes the enable
  term redundant at the ports.
- Rows 152 and 154 of the MSM control units survive and are waived by
  reading the RTL (`mutants/waivers.csv`). Row 152 only weakens an
  assertion of the reducer, and row 154 moves the end of a pass by up to
  one cycle. Rows 107, 122, 127, 130 and 149 are proved equivalent only at
  narrow parameters (the adder steps at `FIELD_W` 12 with a modulus of 13,
  inputs held below the modulus and sums compared with their valids), and
  row 104 is caught only by the width check of the scheduler's lint.
- The MSM engine's full-width top level meets 320 MHz in synthesis
  (`make synth-msm`) by 20.3 ps only, and its 192 endpoints within 100 ps
  all lie in the reducer's rotating pick of the next first-level chain,
  which feeds the decrement of that chain's step count. The same script on
  the RTL before the change of the descriptor queue, which does not touch
  that path, gave -190.8 ps (total negative slack -37,965.9 ps, 320
  endpoints), so the figure moves by about 200 ps with changes elsewhere
  in the block. The path can be cut by applying the running flag after the
  pick and registering the requests a cycle ahead, which was not tried.
- `make synth-msm` times the twelve 384-bit multipliers through a model
  of the multiplier's registered boundary, with the worst bit of each bus
  and a load of 1 fF a pin, and times the inside of the multiplier by its
  own run.
- The routed netlist of the MSM reduced top level is not proved equal to
  its RTL, so `make equiv-bnt_msm_top`, and with it `make pnr`, fails.
  In three runs on this layout, the last within `make pnr` alone on the
  machine, the checker stopped without an answer after 2,617 to 2,686 s,
  before its budget of 3,600 s. Each time it found no relation between the
  registers and proposed naming the reset, which would prove equality only
  from reset and was not done. One run reported 53,838 registers of the
  routed netlist without a partner and 124,612 of the RTL's left unknown.
  The checker's search takes about 16 GB, and in the first run, beside
  other jobs, part of it was stopped when memory ran out. The same block's layout on the RTL before the last timing
  changes (marked (t)) was proved in 437 s. The gate-level cases pass on
  this routed netlist, and every other routed block is proved.
- Hold buffers make up most of the cells of the units whose inputs go
  straight into registers or RAM write pins (the reducer has 20,695 cells
  in synthesis and about 102,000 after layout, the point adder's steps
  227,072 and about 477,000), because their input delays are timed from an
  ideal clock. In the top level these paths come from registers on the
  same clock tree.
- The point adder's steps (`bnt_msm_padd_steps`) meet setup at WC by a few
  picoseconds only, after setup repair to a margin of 150 ps. The worst
  paths run from the product inputs through tens of hold buffers into the
  adders' registers. With setup repaired to zero the block missed setup by
  121 ps after routing.
- The equivalence proofs of the MSM reduced top level, controller, DMA and
  loader take unknown RTL values as don't care. One source is the
  three-entry FIFO's read past its last entry, and the others were not
  traced.
- The MSM loader's report of the lowest offending item is proved only to a
  depth of 16 cycles, which reaches the first two items of a pass
  (`loader.reach`). Its release order is proved for every N. The
  scheduler's wait bounds are proved at retry queues of 3, 4 and 8, and
  at the engine's 32 they rest on the argument in
  [doc/formal.rst](doc/formal.rst), because the proofs at 16 and 32 did
  not finish in 10 minutes. The reducer proofs read the flags of its chain
  modules by name.
- `read_ids_all_in_use` fails and is listed in
  `dv/msm/known_failures.txt`. The MSM engine keeps at most 21 data reads
  outstanding with 1,000-cycle reads, because its loader has eight chunk
  slots, so its 31 data read IDs are never all in use. The specification
  sets only an upper bound, so this is no departure from it, and the cover
  point for an exhausted ID pool is hit by the DMA and loader bench alone.
- The MSM coverage run builds one narrow top level and runs 14 of the CI
  cases and five unit benches on it, so the other narrow builds and the
  other cases are not measured. The abort bins of the one-cycle controller
  states (pass start, result, report) and of a job already stopping, and
  the reducer's pick of a chain below the round-robin turn, are known
  misses in `dv/msm/coverage/known_misses.txt`. In the runs of the
  fixed-order reducer benches the fixed order picked as the round robin
  does, so those benches add no ordering that the others lack.
- A Verilator build of the MSM top level writes the multiplier's code once
  for each of the adder's twelve instances (101 of its 116 MB of C++), so
  the coverage build is compiled without optimization and a case takes 30
  to 130 s of processor time. A hierarchical build of the multiplier did
  not produce an executable.
- The cases that abort an MSM job in the drain, in the reduction and in
  the combination aim at those phases by cycle counts from events at the
  ports, because the phases cannot be told apart there. A change of the
  block's timing makes them fail rather than pass unseen.
- Verilator runs out of memory on the MSM top level and on the whole
  adder at 384 bits (a run was stopped by the kernel, another stopped at
  over 9 GB). The full-width top level is linted by slang, and Verilator
  lints the top level at the narrow build and each unit at 384 bits.
- The top window of a 255-bit scalar at `WINDOW_BITS` 10 holds 5 bits, so
  it has 29 buckets, and the last pass accumulates it with one other
  window. With one addition in flight per bucket, that pass issues an
  addition in 42% of its cycles, against 96% for the other passes (129,861
  in 306,204 cycles, and about 261,900 in 273,100 cycles a pass, counted by
  a probe bound into the run of `make test-msm-perf-2p16`, which is not in
  the repository). Grouping the windows so that the
  top window shares a pass with three others would hide it. The 2^16-point
  job still meets its utilization target, at 85.9%.
- The loader releases 0.26 to 0.30 points a cycle with 150-cycle reads and
  20% ready stalls, just above the 0.25 that four windows a pass need, and
  the last pass of two windows is bound by it.
- The MSM engine's Verilator runs of the adder bench (a 27-minute build)
  and of five top-level cases (`make test-msm-top-verilator`, which passed
  on the current RTL after a 12-minute build) are outside CI, and so is
  `make test-msm-top-384` but for its case `bls_ci_n2`.
- The multiplier's 384-bit constants are checked by simulation only, not by
  a proof. The layout settings of the 384-bit multiplier repeat its modulus
  and its latency of 40 cycles beside the package constant.
- The lane's routed hold slack at the BC corner is +0.2 ps
  (`make pnr-bnt_lane`), a margin that a small change of the lane's layout
  can take away.
- The simulator runs `bnt_top` in two states, so an unknown read from a
  register-file macro model shows as a defined value in the top-level and
  address generator runs. Such a read is caught by the RAM wrapper's
  assertion, and `make test-macros` checks the unknown value in four
  states. The coverage builds do not include the macro branch of the
  wrapper.
- Only a subset of the cases runs under Verilator (`make test-verilator`
  and the coverage list). Toggle coverage is not gated.
- Three testbench files stay above 600 lines of logic
  (`dv/tb/tb_top.sv`, `dv/dma/bnt_dma_tb.sv`,
  `dv/twiddle/bnt_twiddle_tb.sv`), because their drivers and checkers
  share one scoreboard. `dv/tb/tb_top.sv` is formatted by hand, because
  the formatter cannot parse the conditional instance header.
