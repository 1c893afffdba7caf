# Bandoneon-NTT

Bandoneon-NTT is a number-theoretic transform engine over the BLS12-381
scalar field for a proving ASIC. Software queues job descriptors in a ring
in memory. The engine fetches them over its AXI4 master, transforms the
data in an on-chip scratchpad with up to four butterfly lanes, each built
around a fully pipelined 256-bit Montgomery multiplier, and writes the
result and a status word back to memory. Transforms larger than the
scratchpad run as four-step transforms through memory. The target is ASAP7
at 320 MHz.

This is release 1.0. Every feature below is in the RTL and tested at the
top level, the figures of the measured results were taken on the release
RTL unless a row says otherwise, and the checks that are not met are listed
under known issues.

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

## Building and testing

```
make check
```

This is the command that CI runs (`.ci/run`, which also installs the
Python packages it needs). It starts `lint`, `elab`, `test`, `formal`,
`formal-sim`, `coverage` and `mutants` at once. The top-level cases take
half of the cores (`TOP_JOBS`), and the coverage and mutant runs a quarter
each (`COVERAGE_JOBS`, `MUTANT_JOBS`). Each pool starts its longest runs
first. The tools behind each target, with their versions, are listed in
[tools/README.rst](tools/README.rst).

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang, each waiver with its reason in `dv/lint`, the register header, and the RTL's formatting against Verible with the options in `dv/lint/verible_format.flags` (`make format` applies them) |
| `elab` | design rule check of the whole design in synthesis |
| `test` | model self-checks, unit testbenches (the address generator also with the RAMs in the register-file macro models, `test-agen-macros`, and the macro models alone, `test-macros`), top-level cases except `RELEASE_CASES` (the `macros_*` cases with the macro models) |
| `test-verilator` | a subset of the top-level cases under Verilator, on the coverage builds |
| `coverage` | line and branch coverage under Verilator, and the test plan's cover points |
| `formal` | SymbiYosys proofs except `seq.owners` |
| `formal-sim` | the proofs' properties as concurrent assertions in simulation |
| `mutants` | deliberate test bugs from `mutants/table.csv` and `mutants/directed.csv`, each in a copy of the tree against the one bench, case or equivalence proof named in its row |

Some checks take too long for every CI run. They are run before a release
and their figures are recorded below.

| Target | What it runs |
|---|---|
| `test-release` | the seven four-step cases of the full build listed in `RELEASE_CASES` |
| `formal-long` | the sequencer proof in slot order (`seq.owners`) |
| `synth`, `synth-mul`, `synth-lane`, `synth-reduced` | synthesis and timing at the ASAP7 slow corner, 320 MHz |
| `pnr`, `pnr-BLOCK` | synthesis and layout of the blocks below at the ASAP7 WC and BC corners, with a summary of every block's reports |
| `equiv`, `equiv-BLOCK` | proof that each routed block equals its RTL, with the RAM macros compared at their pins |
| `gls` | the cases of `dv/tests/cases/gls` on the routed netlist of the reduced top level, from X and without delays, with the control outputs checked for X at every exit from reset |
| `gls-synth` | the same cases on the synthesized netlist of the reduced top level |
| `mutants-seek` | the narrowest bench or case that kills each row drawn without a test |

The long runs fill their sources from a seed in the testbench, so no script
holds the vectors. Sampled outputs are compared with direct evaluation of
the transform, and round trips with the seeded source. They run in the
simulator, or with `LONG_SIM=verilator` on a threaded Verilator build of
the same testbench.

| Target | What it runs |
|---|---|
| `test-long-2p24` | at 256 bits, an N=2 job, a 2^24-point forward job and the inverse job in place with the round trip |
| `test-long-2p24-w64` | the same N=2 and 2^24-point forward jobs at 64 bits |
| `test-long-2p24-coset-l0-w64` | at 64 bits, a 2^24-point inverse coset job in natural layout and the forward coset job in place with the round trip |
| `test-long-2p16-coset-l0-w64` | the same jobs at 2^16 points with `LOG_ONCHIP` 8 |
| `test-long-3pass` | three-pass jobs at `LOG_ONCHIP` 11 (forward, natural layout, coset, each with the round trip) and 12 (natural layout, coset) at 32 bits |
| `test-long-2p20-w256` | the 2^20-point forward job of the lane utilization target at 256 bits, with the performance counters |
| `test-long-2p21-coset` | at 32 bits, a 2^21-point inverse coset job and the forward coset round trip in place |
| `test-long-2p20-coset-perf` | at 32 bits, a 2^20-point inverse coset job alone, with the performance counters |

## Layout

The full design with four lanes and a 2^12-element scratchpad holds about
1.5 million cells, far more than one layout run takes, so `make pnr` lays
out the wide units on their own and the top level at a reduced size. The
settings of each block are in `syn/pnr/BLOCK/config.mk`, and its
constraints in `syn/*.sdc`.

| Block | Parameters |
|---|---|
| `bnt_mont_mul` | `FIELD_W` 256 |
| `bnt_lane` | `FIELD_W` 256 |
| `bnt_twiddle` | `LANES` 1, `LOG_ONCHIP` 8, `FIELD_W` 256, 36 register-file macros |
| `bnt_dma_rd`, `bnt_dma_wr` | `LOG_ONCHIP` 12, `FIELD_W` 256 |
| `bnt_top`, reduced | `LANES` 1, `LOG_ONCHIP` 10, `FIELD_W` 64, modulus 0x7ffffff900000001, scratchpad and twiddle RAMs in 32 register-file macros |

The reduced top level keeps every unit and its scratchpad banks in macros,
with one lane and a 64-bit field so that it lays out in minutes. Setup is
checked at the WC corner with a clock uncertainty of 60 ps and hold at the
BC corner with 20 ps. The reset input is a false path before placement,
because resets are left unbuffered until clock tree synthesis.

