# Bandoneon-NTT

Bandoneon-NTT is a number-theoretic transform engine over the BLS12-381
scalar field for a proving ASIC. Software queues job descriptors in a ring
in memory. The engine fetches them over its AXI4 master, transforms the
data in an on-chip scratchpad with up to four butterfly lanes, each built
around a fully pipelined 256-bit Montgomery multiplier, and writes the
result and a status word back to memory. The target is ASAP7 at 320 MHz.

```
         APB                                AXI4 master, 512 bits
          |                          AR, R |              | AW, W, B
     +----v----+     +------------+   +----v-----+   +----v-----+
     | bnt_csr |<--->| cmd_queue  |<->|  dma_rd  |   |  dma_wr  |<--+
     +----+----+     +-----+------+   +--+----+--+   +----^-----+   |
          |                | jobs        |    |           |         |
        o_irq        +-----v------+      |    |   store   |  status |
                     |  bnt_seq   |------+----|-----------+---------+
                     +--+-------+-+    load   |
              tables    |       | compute     |
     +------------------v-+   +-v----------+  |  +---------------------+
     | bnt_twiddle        |-->|  bnt_agen  |<-+->| bnt_spad            |
     | mont_mul, 2 x 4    |   +--+------^--+     | 2 buffers x 8 banks |
     | banks              |      |      |        | XOR swizzle         |
     +--------------------+   +--v------+--+     +---------------------+
                              | LANES x    |
                              | bnt_lane   |
                              | (mont_mul) |
                              +------------+
```

## Features

- Forward, inverse, coset and pointwise jobs from 2 points up to
  2^LOG_ONCHIP points resident in the scratchpad, natural or bit-reversed
  layout.
- Descriptor ring with up to three jobs in flight, so one job loads while
  another computes and a third is stored. Jobs complete in ring order, and
  jobs that read or write an earlier job's destination wait for its writes.
- Every input is checked: an element not below the modulus is reported
  with its index and never reduced, and a root whose half power is not -1
  is rejected before anything is written.
- Montgomery multiplier with three Karatsuba levels, CSD constant products
  for Q and P, one product per cycle at a fixed latency of 23 cycles.
- Eight-bank scratchpad with XOR-swizzled addressing, conflict free for
  every stage, every DMA beat and bit-reversed loads.
- Twiddle tables built at job start from the supplied root on the twiddle
  unit's own multiplier.
- AXI4 master with 32 read IDs, out-of-order and interleaved read data,
  4 KiB burst splitting and per-job error reporting.
- Parameters: `LANES` (1, 2, 4), `LOG_ONCHIP` (4 to 12), `FIELD_W` and
  `MODULUS` (tested at 16, 32, 64 and 256 bits).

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
`formal-sim` side by side, then `coverage`, then `mutants`. It took 30
minutes on an 8-core machine in a clean clone. The tools behind each
target, with their versions, are listed in [tools/README.rst](tools/README.rst).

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
| `synth`, `synth-mul` | synthesis and timing at the ASAP7 slow corner, 320 MHz |

## Measured results

Each figure names the make target that measured it. Cycle counts come
from the top-level cases, which run with a read latency of 150 cycles and
ready signals withheld on a random 20% of cycles where the case says so.

| Figure | Result | Target | Measured by |
|---|---|---|---|
| period of back-to-back 2^12-point forward jobs, 4 lanes | 6,177 cycles | at most 7,000 | `make test`, case `perf_l4_o12` |
| one 2^12-point forward job alone, doorbell to status write, 4 lanes | 13,224 cycles | none (see known issues) | `make test`, case `perf_l4_o12` |
| lane utilization of that lone job (`PERF_LANE_OPS` / 4 x `PERF_CYCLES`) | 24,576 / (4 x 13,221), 46% | none at 2^12 | `make test`, case `perf_l4_o12` |
| period of back-to-back 2^12-point forward jobs, 2 lanes | 12,292 cycles | none | `make test`, case `perf_l2_o12` |
| twiddle tables of a 2^12-point job | 4,269 cycles | fits under the compute of the previous job | `make test-twiddle` |
| multiplier latency | 23 cycles | at most 36 | `make test-mul` |
| multiplier, 256 bits, slow corner, 3,125 ps | worst setup slack -4.7 ps, 195,557 cells, 30,122 um^2 | no negative slack | `make synth-mul` |
| full design, 4 lanes, 2^12 scratchpad, slow corner, 3,125 ps | worst setup slack -200.7 ps, 1,277,282 cells, 336,400 um^2 | no negative slack | `make synth` |
| line and branch coverage of `rtl/` | 98.6% lines, 98.1% branches | at least 90% | `make coverage` |
| top-level cases | 55 passed, 0 failed | all pass | `make test` |
| deliberate test bugs (30 rows of `mutants/table.csv`) | 29 killed, 1 survived and waived with its reason in `mutants/waivers.csv` | every row killed, at most two waived | `make mutants` |
| proofs | 7 passed (2 unbounded, 5 bounded at depths 8 to 28), 1 not decided (`mul.full`) | every proof passes | `make formal` |

Synthesis slacks are by ideal clocks, before any repair, as the synthesis
script reports them. The failing paths of the full design are the write
DMA's 64-bit burst address add, the lanes' output add and subtract and
the multipliers' leaf adders. The proofs and their depths are listed in
[doc/formal.rst](doc/formal.rst), and the coverage per file in
[doc/test_plan.rst](doc/test_plan.rst).

## Known issues

- The four-step path is not built. `CAPS.MAX_LOG_N` is the smaller of
  `LOG_ONCHIP` and the two-adicity of the modulus, and every job above
  2^LOG_ONCHIP elements, pointwise jobs included, ends as a bad
  descriptor. The 2^20-point lane utilization target (at least 85%), the
  2^24-point transform, natural layout above 2^LOG_ONCHIP points, per-pass
  tables for large coset jobs, the partial-overlap rule for large jobs,
  chunked pointwise jobs and an AXI error in the row pass are therefore
  neither built nor tested.
- A lone 2^12-point forward job takes 13,224 cycles from doorbell to status
  write, so it does not complete within 7,000 cycles. The target is met as
  the period of back-to-back jobs (6,177 cycles). A lone job must cross the
  bus twice and build its tables first.
- The full design misses 320 MHz at the slow corner in synthesis by
  200.7 ps, and the multiplier alone by 4.7 ps, after two rounds of
  re-pipelining the multiplier (registered operands, then prefix adders for
  every carry-propagate add and Karatsuba half sum).
- `make pnr` (layout of the units, equivalence of the routed netlists,
  gate-level simulation from X) is not written. Hold timing has not been
  checked.
- The proof of the whole multiplier at 16 bits (`mul.full`) is not decided
  by the solver, because it has to show that the Karatsuba product equals
  the product. `make formal` runs it with a 300-second limit and reports it
  as a known failure. The reduction stage, which holds the rounding carry,
  is proved (`mul.reduce`), and the whole multiplier is checked by
  simulation at 16, 32, 64 and 256 bits.
- The read DMA never holds `o_axi_rready` low, so the cover point for a
  read data stall can never be hit. It is listed in
  `dv/coverage/known_misses.txt`.
- The write DMA takes one store at a time and ends it only when every write
  response is in. That alone keeps the writes of two jobs to one
  destination in order, so no case can show that the sequencer's own check
  of that rule works.
- Only a subset of the cases runs under Verilator (`make test-verilator`
  and the coverage list). The FIFO at a depth of 16 is checked in
  simulation only, because its proof did not finish. Toggle coverage is
  not gated.
