Bandoneon-NTT test plan
=======================

The block is verified at its ports. The top-level testbench (``tb_top``)
connects ``bnt_top`` to an APB master and to an AXI4 slave memory with
configurable read and write latency, ready stalls, reordering across IDs
and error injection. Each case is a JSON file in ``dv/tests/cases``. The
Python reference model (``dv/model/bnt_model.py``) turns a case into a
script of memory preloads, register accesses, waits and checks, and every
expected value in the script comes from the model. A case passes when
every check of its script passes and no bus protocol error, assertion
failure or watchdog expiry is seen.

The cases run in the simulator (``make test-top``) and under Verilator
(``make test-verilator`` for a short list, ``make coverage`` for the
coverage list). The multiplier, lane, twiddle unit, address generator,
DMA, bit-reversal pass and register-file macro models also have unit
testbenches (``make test-units``), which are not part of the coverage
figures below.

The multiplier testbench compares every product with the Python model of
``dv/mul/mul_vectors.py`` and measures the latency of each one, from the
cycle it is issued to the cycle its result comes out. It runs the NTT
engine's builds at 16, 32, 64 and 256 bits with ``LATENCY`` 34, and the
MSM engine's builds at 384 bits with the BLS12-381 base field prime and at
64 bits with the test prime 0x3fffffffffffffc7, both with ``LATENCY`` 40
(``make test-mul-384`` and ``make test-mul-64q``). A product fails when
its latency is above the specification's target, given to the testbench
as its own parameter ``LATENCY_TARGET`` (at most 36 cycles for the NTT
engine's builds and 40 for the MSM engine's, set in the Makefile), or when
it differs from ``LATENCY``. A reset drops only the products still inside
the pipeline, and a product older than either bound when a reset starts
fails. The testbench stops when ``LATENCY_TARGET`` is not set, and the log
gives the least and greatest latency measured.

Runs outside the suite showed these checks failing. ``test-mul-256`` with
the target set to 33 cycles, and ``test-mul-256`` and ``test-mul-384``
with the multiplier padded two cycles past their targets (``LATENCY`` 38
and 42), each failed with ``took N cycles, above the target``. Padded to
36 cycles, ``test-mul-256`` passed. A behavioural stand-in for the
multiplier, outside the repository, was run on the testbench at 256 and
384 bits. It failed when every product, one in 100 or one in 1,000 took
longer than the target, when a product was dropped, when no product came
out, and when products were late or dropped in the run just before the
mid-run reset. The last of these passed before the reset check was added. Each build takes the
operands 0, 1 and p-1 in all nine pairs, one product each whose sum before
the subtraction is p+1, p+2, p+3, p-1, p-2 and p-3, the 8 pairs of fewest and
the 8 of most carry from the dropped columns out of 2,000 random ones, and
3,000 random pairs with and without bubbles. It ends with a reset while
the pipeline is full and a product in the first cycle after it.

Seven four-step cases of the full build take over 100 s of CPU each
(``fs_full_2p13``, ``fs_full_2p16``, ``fs_coset_full_2p13``,
``fs_l0_full_2p13``, ``fs_sweep_o8_w256_l4``, ``fs_sweep_o12_w256_l4`` and
``pw_s3_w256_o12_l4``). They are listed in ``RELEASE_CASES`` in the
Makefile, left out of ``make test-top`` and CI, and run before a release by
``make test-release``. Every other case runs in CI, the longest first.

Features and cases
------------------

Section names refer to the interface specification.

.. list-table::
   :header-rows: 1

   * - Feature
     - Specification section
     - Cases
   * - Register reset values, access types, unmapped offsets
     - Registers, APB slave
     - ``registers``, ``reset_traffic``
   * - Ring configuration locked while enabled or busy, ``RING_HEAD``
       not below ``RING_SIZE`` ignored
     - Registers
     - ``registers``, ``reset_traffic``
   * - Forward and inverse transforms of every resident size, both layouts
     - Arithmetic, Transform sizes and layouts
     - ``sweep_*``, ``roundtrip_w16``, ``roundtrip_w256``
   * - Coset transforms
     - Arithmetic
     - ``roundtrip_w16``, ``roundtrip_w256``, ``random_*``
   * - Pointwise products of every size, in place and out of place
     - Arithmetic
     - ``pointwise_w16_l4``, ``pointwise_w256_l1``
   * - Operands 0, 1, p-1 and their Montgomery forms
     - Arithmetic
     - ``corners_w16``, ``corners_w256``
   * - Montgomery sums just below and just above p x R
     - Arithmetic
     - ``mont_edge_w16``, ``mont_edge_w64``, ``mont_edge_w256``
   * - Lane counts 1, 2 and 4, ``LOG_ONCHIP`` from 4 to 12, field widths
       16, 32, 64 and 256
     - Parameters
     - ``sweep_*``, ``random_*``
   * - Scratchpad, twiddle and factor stream RAMs in the register-file
       macro models, with every macro shape and one row, several rows
       and several columns of macros, in resident and four-step jobs of
       both layouts
     - Parameters, Transform sizes and layouts
     - ``macros_resident_w64_o10_l1``, ``macros_fs_w64_o10_l1``,
       ``macros_w256_o8_l2``, ``make test-agen-macros``
   * - Bad root: not below p, bits above ``FIELD_W``, not primitive
     - Arithmetic, Job outcomes
     - ``bad_root``, ``bad_root_w16``, ``interrupt``
   * - Non-canonical input and the lowest offending index
     - Job outcomes
     - ``non_canonical``, ``non_canonical_w16``, ``interrupt``
   * - Every bad descriptor rule, and near misses that are valid
     - Job outcomes
     - ``bad_desc``
   * - Outcome priority
     - Job outcomes
     - ``bad_desc``, ``axi_read_error``
   * - Read and write errors on data bursts
     - Job outcomes
     - ``axi_read_error``, ``axi_write_error``
   * - Queue errors on a descriptor fetch and on a status write, and the
       restart after ``CTRL.ENABLE`` is set again
     - Abort and queue errors
     - ``queue_fetch_error``, ``queue_status_error``, ``high_address``
   * - Outcomes kept behind a failed status write (SLVERR on the first job,
       DECERR on a later one and again on its rewrite), written in ring order
       after the enable, with an in-place transform that shows a second run
     - Abort and queue errors
     - ``queue_status_kept_w16``
   * - No descriptor fetch after clearing ``CTRL.ENABLE`` or writing
       ``CTRL.ABORT`` while a data read waits on AR, and the queued jobs
       running normally after the enable
     - Descriptor ring, Abort and queue errors
     - ``queue_disable_fetch_w16``
   * - Abort with jobs in flight, then a new job
     - Abort and queue errors
     - ``abort``
   * - ``CTRL.ENABLE`` gating fetches, cleared with jobs in flight
     - Descriptor ring
     - ``enable_gate``, ``disable_in_flight``
   * - Interrupt enables, the job IRQ bit, W1C clearing
     - Interrupt
     - ``interrupt``, ``queue_fetch_error``, ``queue_status_error``
   * - Ordering between jobs: dependent sources, shared destinations,
       appends while busy
     - Ordering between jobs
     - ``mixed_stream``, ``append_while_busy``, ``random_*``,
       ``desc_fetch_ar_stalls`` (appends during four-step jobs, with the
       descriptor fetch waiting on a stalled read address)
   * - Source and destination overlapping within one job
     - Ordering between jobs
     - ``overlap_in_job``
   * - Ring wrap and descriptors rewritten while idle
     - Descriptor ring
     - ``ring_wrap``
   * - Ring and vectors above 4 GiB
     - Descriptor format, Abort and queue errors
     - ``high_address``
   * - Reset in mid-traffic and an access in the first cycle after reset
     - Reset
     - ``reset_traffic``
   * - Job period of back-to-back 2^12-point jobs at four lanes
     - Performance
     - ``perf_l4_o12``
   * - Four-step forward and inverse transforms and round trips at the
       first four-step size, two-pass and three-pass sizes and
       ``CAPS.MAX_LOG_N``, ``LOG_ONCHIP`` 4, 5, 6, 8 and 12, lanes 1, 2 and
       4, and a size above ``MAX_LOG_N``
     - Transform sizes and layouts
     - ``fs_o4_w16_l1``, ``fs_o5_w32_l2``, ``fs_o6_w16_l4``,
       ``fs_o8_w16_l4``, ``fs_o8_w32_l1``, ``fs_full_2p13``,
       ``fs_full_2p16``
   * - The four-step path at every ``LOG_ONCHIP`` from 7 to 11, at field
       widths of 16, 32 and 64 bits with operands 0, 1 and p-1, and at a
       two-adicity below 3 x ``LOG_ONCHIP`` - 6 (a job at ``MAX_LOG_N``
       runs and one above it is a bad descriptor)
     - Parameters, Transform sizes and layouts
     - ``fs_o7_w16_l4``, ``fs_o9_w64_l2``, ``fs_o10_w32_l1``,
       ``fs_o10_w32_l4_3p``, ``fs_o11_w16_l2``, ``fs_o11_w64_l4``, ``make
       test-long-3pass`` (three passes at ``LOG_ONCHIP`` 11)
   * - Four-step bad descriptors (alignment, coset generator, partial
       overlap of either source) and equal start addresses in place
     - Job outcomes
     - ``fs_bad_desc``, ``pw_overlap_w32_o5_l2``,
       ``fse_coset_bad_desc_w16``, ``fse_coset_bad_desc_w256``
   * - Four-step transforms in layout 0, forward and inverse, in place and
       out of place, at two-pass and three-pass sizes and ``MAX_LOG_N``,
       with galois as an independent check of the model
     - Transform sizes and layouts
     - ``fs_l0_o4_w16_l1``, ``fs_l0_o5_w32_l4``, ``fs_l0_o6_w16_l2``,
       ``fs_l0_o7_w32_l1``, ``fs_l0_o8_w32_l4``, ``fs_l0_o10_w32_l4_3p``,
       ``fs_l0_full_2p13``, ``make test-model``, ``make test-long-3pass``
       (three passes at ``LOG_ONCHIP`` 11 and 12), ``make
       test-long-2p24-coset-l0-w64``
   * - Four-step coset transforms in both layouts, forward and inverse,
       at two-pass and three-pass sizes
     - Arithmetic, Transform sizes and layouts
     - ``fs_coset_o4_w16_l2``, ``fs_coset_o5_w32_l1``,
       ``fs_coset_o6_w16_l4``, ``fs_coset_o7_w16_l2``,
       ``fs_coset_o8_w32_l1``, ``fs_coset_o10_w32_l4_3p``,
       ``fs_coset_full_2p13``, ``make test-long-2p21-coset``, ``make
       test-long-3pass`` (three passes at ``LOG_ONCHIP`` 11 and 12),
       ``make test-long-2p24-coset-l0-w64``
   * - Round trips of layout 0 with and without coset and of coset in
       layout 1, with other roots and generators
     - Arithmetic
     - ``fs_rt_o4_w32_l4``, ``fs_rt_o6_w16_l1``, ``fs_rt_o7_w32_l2``
   * - Layout 0, coset and chunked pointwise jobs at every ``LOG_ONCHIP``
       from 4 to 12, lanes 1, 2 and 4, field widths 16, 32, 64 and 256,
       and at ``MAX_LOG_N`` of a build whose two-adicity is below 3 x
       ``LOG_ONCHIP`` - 6
     - Parameters, Transform sizes and layouts
     - ``fs_sweep_o4_w16_l1`` to ``fs_sweep_o12_w256_l4`` (nine cases)
   * - Chunked pointwise jobs of 2 to 8 chunks, in place on either source
       and out of place, operands 0, 1 and p-1
     - Arithmetic, Transform sizes and layouts
     - ``pw_chunks_w16_o4_l1``, ``pw_chunks_w32_o6_l4``,
       ``pw_chunks_w256_o6_l1``, ``pw_chain_w16_o6_l2``
   * - A 2^14-point pointwise job followed at once by a resident coset job
       and more resident jobs
     - Ordering between jobs
     - ``pw_s3_w256_o12_l4``, ``pw_s3_w16_o6_l4``
   * - Non-canonical elements and read errors in either source of a
       chunked pointwise job
     - Job outcomes
     - ``pw_noncanon_w32_o6_l2``, ``pw_read_error_w16_o6_l4``,
       ``fse_pw_axi_error_o6``
   * - Non-canonical input, read and write errors, bad roots, abort and
       reset during the bit-reversal pass and the coset pass
     - Job outcomes, Abort and queue errors, Reset
     - ``fse_l0_non_canonical_o4``, ``fse_l0_non_canonical_o7``,
       ``fse_l0_axi_error_o5``, ``fse_l0_axi_error_o7``,
       ``fse_l0_bad_root_o7``, ``fse_coset_bad_root_o5``,
       ``fse_l0_abort_o5``, ``fse_coset_abort_o4``, ``fse_l0_reset_o5``
   * - Every register and field written and read, reserved bits,
       unmapped offsets, read-only registers under writes, ``CAPS`` and
       ``FIELD`` of four builds
     - Registers, APB slave
     - ``reg_map_w16_o4_l1``, ``reg_caps_w16_o8_l2``,
       ``reg_caps_w32_o6_l2``, ``reg_caps_w64_o9_l4``,
       ``reg_caps_w256_o12_l4``
   * - AXI stall counters against the testbench's own count at the ports,
       with clears during traffic
     - Registers
     - ``reg_stall_w16_o6_l4``, ``reg_caps_*``
   * - A four-step job between resident jobs that produce its source and
       read its destination
     - Ordering between jobs, Transform sizes and layouts
     - ``fs_ordering``
   * - Non-canonical input of a four-step job at the last index and in
       several batches, and a bad root at a four-step size
     - Job outcomes, Transform sizes and layouts
     - ``fs_non_canonical``, ``fs_bad_root``, ``fs_bad_root_read_error``
       (a bad root wins over a read error on the first source burst)
   * - Read and write errors in column and row passes, each followed by
       jobs of other sizes
     - Job outcomes, Transform sizes and layouts
     - ``fse_row_error_w16``, ``fse_column_error_w32``,
       ``fse_row_error_w256_o12``
   * - Abort in the first, middle and last pass, then a new job
     - Abort and queue errors
     - ``fse_abort_passes_w16``
   * - Reset in the middle of a four-step job and an access in the first
       cycle after reset
     - Reset
     - ``fse_reset_w32``
   * - Lane utilization of a 2^20-point four-step job at four lanes
     - Performance
     - ``fs_perf_2p20`` (at a field width of 32 bits), ``make
       test-long-2p20-w256``
   * - The ordering cases with every write held until its response and
       write responses of different IDs returned in a random order
     - Ordering between jobs, Memory traffic
     - ``same_dst_order_wreorder``, ``mixed_stream_wreorder``,
       ``write_error_chain_wreorder``, ``overlap_in_job_wreorder``,
       ``append_while_busy_wreorder``, ``fs_ordering_wreorder``
   * - Two jobs in flight with partly shared destinations and sources,
       the earlier job's writes answered 2,500 to 3,000 cycles late, and
       no write of the later job offered before those responses
     - Ordering between jobs
     - ``dst_overtake_wreorder``
   * - Two failing bursts in one job, the first error response coming
       from the burst requested second: two reads, and a read and a write,
       in the column pass and in the row pass of a two-pass job, two reads
       of a resident job, one read in each source of a resident pointwise
       job, and a read and a write of a resident job (the read ends it)
     - Job outcomes
     - ``fse_two_err_col_reads``, ``fse_two_err_col_read_write``,
       ``fse_two_err_row_reads``, ``fse_two_err_row_read_write``,
       ``two_err_reads``, ``two_err_pointwise``, ``two_err_read_write``

Every case sets the memory's read and write latency, its stall rate and
reordering across IDs on its first script line, so backpressure and
out-of-order responses are present in all of them.

``fs_perf_2p20`` judges the lane utilization target with the testbench's
utilization step, which runs after the job's status write and fails below
85% or when ``PERF_LANE_OPS`` exceeds four lanes times the cycles from the
descriptor fetch to the status write. A copy of the case with a bound of
99%, above the measured 98.64%, was run outside the suite and failed with
the message ``utilization expected at least 99% seen 98.64%``.

Performance cases
-----------------

``perf_l4_o12`` runs six back-to-back 2^12-point forward jobs at four
lanes and then one job alone. ``perf_l2_o12`` runs five back-to-back jobs
of the same size at two lanes. Both use a memory with a read latency of
150 cycles, a write response latency of 20 cycles and reordering across
IDs, which holds its ``AWREADY``, ``WREADY``, ``ARREADY``, ``RVALID`` and
``BVALID`` low on a random 20% of cycles each. The period is the time from
the status write response of the third job to that of the last job of the
stream, divided by the number of job periods in between (three at four
lanes, two at two lanes) and rounded down. The lone job is timed from the
start of its doorbell write to ``RING_HEAD`` to its status write response,
which is 4 cycles more than its ``PERF_CYCLES``. ``perf_l4_o12`` fails
above a period of 7,000 cycles. ``perf_l2_o12`` fails above 17,578 cycles,
a bound derived from its issue and transfer cycles that is not a target.
The lone job has no limit.

The stalls are drawn from the fifth value of the case's ``config`` line
(31 in ``perf_l4_o12`` and 130 in ``perf_l2_o12``). The case's ``seed``
sets the source data. The runner's ``--seed`` (``make SEED``) sets the
simulator's random start state, and both cases gave the same figures with
it at 1 and at 2. To show the spread, both cases were run with the stall
seed set to 1 to 24, 31 and 130, on copies of the case files that differed
in that value alone. The copies were run by ``dv/run_top.py --cases`` with
the run command and macro options of ``make test-top`` and ``--jobs 2``,
and all 52 runs passed. The copies are not kept in the repository.

.. list-table::
   :header-rows: 1

   * - Figure
     - Committed case
     - Range over 26 stall seeds
     - Limit
   * - period, 4 lanes (``perf_l4_o12``)
     - 6,190 cycles
     - 6,176 to 6,228 cycles
     - at most 7,000 cycles
   * - lone job, doorbell to status write, 4 lanes (``perf_l4_o12``)
     - 13,338 cycles
     - 13,294 to 13,365 cycles
     - none
   * - period, 2 lanes (``perf_l2_o12``)
     - 12,328 cycles
     - 12,307 to 12,372 cycles
     - at most 17,578 cycles, not a target

The committed figures are those of ``make test-top
TOP_CASES="perf_l4_o12 perf_l2_o12"``. The sweep gave the same figures at
seed 31 for ``perf_l4_o12`` and at seed 130 for ``perf_l2_o12``.

Memory timing and ordering checks
---------------------------------

The memory normally writes a burst's data when its last beat arrives and
answers it later. In write order mode (the sixth value of a config line)
the data is held until the response is given, so a read issued before that
response sees the old data. Responses of different AWIDs are then given in
a random order, each with up to the write latency added at random, and
responses of one AWID stay in order.

A delay rule adds latency to every burst that touches its range, and an
error rule can hold its error response back by a number of cycles. A hold
keeps ARREADY low while a read burst that touches its range is offered, so
every later read waits behind it, and a watch counts the bursts that touch
its range. A write order rule names a first and a later range. Every cycle
in which the block offers a write that touches the later range while a
write to the first range waits for its response, or a write to the first
range after one to the later range, is counted as a violation. The rule
fails when it has a violation or when either range was never written. The
model makes a rule for every two jobs of one step whose destinations
overlap and which both complete with DONE. Its ranges are the longest parts
of the two destinations that no other job of the step writes, so every
write to them belongs to a known job. A step that does not wait, or that is
queued while earlier jobs are still pending, gets no rules.

The memory logs every error response with the cycle of its request and the
cycle in which the block took it. A job that meets two error rules is checked
against that log. Its status word must be the one the model gives for the
rule whose error response arrived first, and ``ERR_ADDR`` must be the start
address of that burst as logged. The check also fails when the first
response to arrive came from the first failing burst requested, because the
case would then not separate the two orders. The model raises an error for
a job whose outcome would depend on timing that the log does not record,
such as a counted rule in the pass that the error ends.

RAM macro builds
----------------

A case whose build sets ``macros`` is built with ``BNT_RAM_MACROS`` and
the macro models, and so are the address generator runs of
``make test-agen-macros``. The builds below place every macro shape and
each arrangement of the wrapper.

.. list-table::
   :header-rows: 1

   * - Build
     - Scratchpad bank
     - Twiddle bank
     - Factor stream powers
   * - ``macros_*_w64_o10_l1`` (1 lane, ``LOG_ONCHIP`` 10, 64 bits)
     - 128 x 64, one macro
     - 128 x 64, two rows
     - behavioural (4,096 bits)
   * - ``macros_w256_o8_l2`` (2 lanes, ``LOG_ONCHIP`` 8, 256 bits)
     - 32 x 46, six columns
     - 64 x 64, four columns
     - 64 x 64, four columns
   * - ``test-agen-macros-4-256-8`` (4 lanes, ``LOG_ONCHIP`` 8, 256 bits)
     - 32 x 46, six columns
     - model in the testbench
     - none
   * - ``test-agen-macros-2-32-11`` (2 lanes, ``LOG_ONCHIP`` 11, 32 bits)
     - 128 x 64, two rows
     - model in the testbench
     - none

The simulator runs ``bnt_top``, and the units of the address generator
bench, in two states, so an unknown read of an address that is written in
the same cycle would show there as a defined value. Such a read is caught
by the wrapper's assertion instead. ``make test-macros`` runs the three
models alone in four states and checks that this read returns unknown
data, that the write still lands, and that reads, holds, masked writes and
reads beside a write of another address return the stored data.

Cover points
------------

The cover points are counted by ``dv/tb/bnt_cover.sv``, which is bound to
``bnt_top`` and observes only its ports. Register values are taken from
APB reads that the script makes. Descriptor fields are taken from the
descriptor fetch (ARID 31), and an outcome is counted when its status
write has an OKAY response, matched to its descriptor by address. Verilator
does not report covergroup hits (``get_coverage()`` returns 0), so the
module keeps its own counters and prints one line per bin at the end of the
run. ``make coverage`` sums the bins over all cases and fails when a bin
is zero, when a point of this table is not counted, or when a counted
point is missing from this table.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
     - Counted when
   * - ``job_kind``
     - forward, inverse and pointwise, crossed with natural and reversed
       layout and with plain and coset (12 bins)
     - a job of that kind completes with DONE
   * - ``opcode``
     - forward, inverse, pointwise, reserved
     - a descriptor with that opcode is fetched
   * - ``outcome``
     - done, bad_root, non_canonical, axi_error, aborted, bad_desc
     - a status word with that code is written
   * - ``size``
     - two, onchip
     - a transform of N = 2, or of N = 2^LOG_ONCHIP, completes with DONE
   * - ``axi_error``
     - read_slverr, read_decerr, write_slverr, write_decerr
     - an AXI_ERROR status carries that channel and response
   * - ``bus_error``
     - read_data, read_descriptor, write_data, write_status
     - an error response arrives on that kind of burst
   * - ``queue_error``
     - fetch, status_write
     - a descriptor fetch returns an error, or ``QERR_INFO`` is read with
       the status write channel and an error response
   * - ``read_order``
     - reorder, interleave
     - a read burst starts before an older burst of another ID, or a beat
       arrives while a burst of another ID is partly returned
   * - ``stall``
     - rready, wready, arready, awready
     - a valid signal is high and its ready low
   * - ``jobs_in_flight``
     - three
     - ``STATUS.JOBS`` is read as 3
   * - ``irq``
     - set, cleared
     - ``o_irq`` rises, or falls outside reset
   * - ``abort``
     - in_flight
     - ``CTRL.ABORT`` is written after the last ``STATUS`` read showed a
       job in flight
   * - ``disable``
     - in_flight
     - ``CTRL.ENABLE`` is cleared without an abort after the last
       ``STATUS`` read showed a job in flight
   * - ``reset``
     - mid_traffic, first_cycle_access
     - reset is asserted while an AXI burst is outstanding, or an APB
       access set up in the first cycle after a later reset completes
   * - ``apb``
     - slverr
     - an APB access completes with ``o_pslverr`` high
   * - ``ring``
     - wrap
     - a descriptor fetch goes to a lower address than the previous one
       with no ring reprogramming or reset between them

The module also prints, for information only, the largest number of read
bursts outstanding at once and the number of cycles in which
``o_axi_bready`` held back a write response. The specification allows the
block to hold ``o_axi_bready`` low but does not require it, so it is not a
cover point.

Code coverage
-------------

``make coverage-ntt`` builds ``tb_top`` with Verilator at every parameter
set that its cases use, with line coverage (``--coverage-line``) and the
cover module, runs the cases in parallel, merges the data files with
``verilator_coverage`` and reports every file under ``rtl/`` outside
``rtl/msm``. ``make coverage`` runs it beside ``make coverage-msm``, the
MSM engine's own coverage, which the MSM engine test plan describes, and
fails when either fails. ``make coverage-ntt`` fails
when a case fails, when a case leaves no coverage data, when line or branch
coverage of the RTL is below 90%, or when a cover point bin is zero. The
case list is ``COVERAGE_CASES`` in ``dv/coverage/coverage.mk``. The
merged data, an annotated copy of each source and the list of uncovered
lines and branches are written to ``build/coverage/report``.

Verilator places a coverage point on every block of statements. A point
lists the source lines of its block, and it is either a line point (a
plain block, a case item or an ``else if`` arm) or a branch point (the
taken and not-taken arm of an ``if``, including an ``else`` that is not
written, and both arms of a ``?:``). The report counts them as follows.

- Points are merged over instances and over builds, so a point counts as
  hit when it was hit in any instance of its module at any parameter set.
- A line is counted when at least one point lists it, and it is covered
  when every point that lists it was hit.
- A branch is a branch point, a case item or an ``else if`` arm. Each
  counts once and is covered when hit.
- Code in a generate branch that no build elaborates has no points, so it
  is in neither count. The macro mapping of ``bnt_ram_1r1w`` is such
  code, because it is elaborated only in synthesis and in the simulator
  runs that define ``BNT_RAM_MACROS``, none of which is in the coverage
  list.
- Concurrent assertions and continuous assignments carry no points, so
  files made only of them (for example ``bnt_top.sv`` and
  ``bnt_prefix_adder.sv``) show no points. Toggle coverage is the only
  measure of that logic.

Toggle coverage is reported, without a limit, when the target runs with
``COVERAGE_TOGGLE=1``.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` lists every excluded region with its
reason, and the report prints, for each, how many points it removed and
how many of those were hit. Three kinds of code are excluded.

- Checker state under ``ifndef SYNTHESIS`` that exists only to feed
  assertions.
- Conditions computed only for assertions (the address generator's bank
  and interlock checks, the scratchpad's bank conflict function). Their
  failure arms run only when an assertion fails.
- The package's constant functions, which compute parameters, widths and
  multiplier constants during elaboration and are never called while the
  simulation runs.

An exclusion that matches no line fails the run.

Known misses
~~~~~~~~~~~~

``dv/coverage/known_misses.txt`` lists cover point bins that no case can
hit, each with its reason. A listed bin that stays at zero does not fail
the run, and the report prints it with its reason. The only entry is
``stall rready``: the read DMA drives ``o_axi_rready`` high in every cycle
outside reset, so the memory cannot see a read data stall. The
specification allows the stall but does not require it.

Results
~~~~~~~

The figures below were measured by ``make coverage`` with the case list
in ``dv/coverage/coverage.mk`` (39 cases over 13 builds, all passing) on
the RTL with the multiplier's current Karatsuba leaves, with
``COVERAGE_JOBS=2`` and ``COVERAGE_BUILD_JOBS=1``, in 42 min 46 s on the
shared machine. The package functions ``mul_mask``, ``csd_count`` and
``mul_leaf_selects`` joined the exclusions after that run, and the table
gives the report of the same data with them excluded. Files with no points
are omitted, and a dash marks a file with lines but no branches.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branches
   * - ``agen/bnt_agen.sv``
     - 240/240
     - 83/83
   * - ``bnt_pkg.sv``
     - 35/35
     - 4/4
   * - ``cmdq/bnt_cmd_queue.sv``
     - 198/200
     - 98/100
   * - ``common/bnt_fifo.sv``
     - 11/11
     - 12/12
   * - ``common/bnt_ram_1r1w.sv``
     - 4/4
     - 4/4
   * - ``csr/bnt_csr.sv``
     - 121/121
     - 70/70
   * - ``csr/bnt_perf_counter.sv``
     - 9/9
     - 2/2
   * - ``dma/bnt_dma_rd.sv``
     - 230/232
     - 74/75
   * - ``dma/bnt_dma_wr.sv``
     - 165/165
     - 73/73
   * - ``dma/bnt_dma_wr_read.sv``
     - 64/64
     - 16/16
   * - ``lane/bnt_lane.sv``
     - 44/44
     - 12/12
   * - ``lane/bnt_lane_addsub.sv``
     - 9/9
     - 4/4
   * - ``lane/bnt_lane_delay.sv``
     - 4/4
     - -
   * - ``mul/bnt_mont_mul.sv``
     - 6/6
     - 2/2
   * - ``mul/bnt_mul_adder.sv``
     - 14/14
     - 2/2
   * - ``mul/bnt_mul_delay.sv``
     - 4/4
     - -
   * - ``mul/bnt_mul_reduce.sv``
     - 3/3
     - 2/2
   * - ``mul/bnt_mul_tree.sv``
     - 2/2
     - -
   * - ``seq/bnt_seq.sv``
     - 22/22
     - 19/19
   * - ``seq/bnt_seq_bitrev.sv``
     - 154/155
     - 75/76
   * - ``seq/bnt_seq_first_error.sv``
     - 7/7
     - 8/8
   * - ``seq/bnt_seq_fourstep.sv``
     - 163/166
     - 98/101
   * - ``seq/bnt_seq_fourstep_batches.sv``
     - 79/79
     - 39/39
   * - ``seq/bnt_seq_fourstep_req.sv``
     - 110/111
     - 44/45
   * - ``seq/bnt_seq_resident.sv``
     - 289/289
     - 139/140
   * - ``spad/bnt_spad.sv``
     - 54/54
     - 8/8
   * - ``twiddle/bnt_twiddle.sv``
     - 43/44
     - 18/19
   * - ``twiddle/bnt_twiddle_ram.sv``
     - 49/49
     - 8/8
   * - ``twiddle/bnt_twiddle_schedule.sv``
     - 224/227
     - 93/95
   * - ``twiddle/bnt_twiddle_stream.sv``
     - 217/220
     - 95/97
   * - total
     - 2574/2590 (99.4%)
     - 1102/1116 (98.7%)

Every cover point bin was hit except the known miss ``stall rready``.
Toggle coverage was measured once, on one build (``LANES=1``,
``LOG_ONCHIP=6``, ``FIELD_W=16``) with the four cases of that build, by
``make coverage COVERAGE_TOGGLE=1`` with ``COVERAGE_CASES`` set to them:
49651 of 73534 toggle points (67.5%). The full case list has not been run
with toggle coverage.

Uncovered code
~~~~~~~~~~~~~~

The code below was left uncovered in the run of the table above. The
coverage report gives the line numbers of each run.

.. list-table::
   :header-rows: 1

   * - File
     - Code
     - Reason
   * - ``bnt_cmd_queue.sv``
     - default arm of the descriptor hold state
     - every state has its own arm
   * - ``bnt_cmd_queue.sv``
     - ``QERR_INFO.RESP`` taken from an earlier beat
     - needs a descriptor fetch whose first beat has an error response and
       whose last beat is OKAY, which the testbench memory cannot produce
       because it gives one response to a whole burst
   * - ``bnt_dma_rd.sv``
     - the read address generator stopped before the end of a load
     - no case ends a load while its read addresses are still being
       issued, for example an abort during the load of a 2^LOG_ONCHIP-point
       job with frequent ``i_axi_arready`` stalls
   * - ``bnt_seq_bitrev.sv``, ``bnt_seq_fourstep.sv``
     - default arms of the pass and job states
     - every state has its own arm
   * - ``bnt_seq_fourstep.sv``
     - the stream cancel when a job ends in its root check or in its
       bit-reversal pass
     - the twiddle unit has no stream running in these states in any case
       of the coverage list, so the job goes straight to its report
   * - ``bnt_seq_resident.sv``
     - a second read error of a pointwise job that arrives after the
       first was kept
     - ``two_err_pointwise`` takes it in ``make test``, and it is not in
       the coverage list
   * - ``bnt_seq_fourstep_req.sv``
     - the column branch of the axis length function
     - counted as never taken, although column passes, which take it, run
       in the coverage list. The cause was not investigated.
   * - ``bnt_twiddle_schedule.sv``
     - a cancel in two build states
     - the cancels are covered by ``make test-twiddle`` only
   * - ``bnt_twiddle_schedule.sv``, ``bnt_twiddle.sv``
     - default arms of the build state and of the operand select
     - every state and operand code has its own arm
   * - ``bnt_twiddle_stream.sv``
     - default arms of the stream state and of the operand select
     - every state and operand code has its own arm

Deliberate test bugs
--------------------

The tests are measured by deliberate test bugs, which are one-line faults
planted in copies of the RTL, never in the product. Each row of
``mutants/table.csv`` gives the unit, file and line, the fault operator,
the old and the new text of the line, and the one test that must kill the
fault. That test is a unit bench of one build (``test-mul-16``,
``test-agen-1-16-6``), a lint target of one build (``lint-narrow``), one
top-level case (``case:NAME``) or an equivalence proof (``proof:NAME``), so
that a row runs a few seconds of simulation rather than a whole target.
The case of a row in an MSM unit is one of the MSM engine's top-level
cases in ``dv/msm/tests/cases``, run at ``FIELD_W`` 64 as ``make
test-msm-top`` runs it, because the two engines have cases of the same
name.

``make mutants`` first runs every bench and case named in the table on the
unchanged tree, and a test that fails there kills nothing. It then copies
the tree without ``.git`` and the build folder, applies one row, checks
that the copy elaborates, and runs the row's test. Top-level cases reuse
the scripts that the model wrote for the unchanged run, so the model runs
once per case. A row is killed when its test fails. A copy that does not
elaborate, a compile error in the simulator and a time-out of the run are
not kills, while an expired testbench watchdog is. A survivor passes only
when it is waived with its reason in ``mutants/waivers.csv``, and at most
two waivers may stand for the rows of each engine.

A row whose fault no test can reach is given a proof instead. The proof
reads the unit of the copy and the same unit of the unchanged tree as
synthesis sees them (``SYNTHESIS`` defined, assertions ignored), builds a
miter of the two in Yosys and runs ABC's ``dprove`` on it. Every register
of both designs starts at zero, and a wrapper in ``mutants/proofs`` forces
a reset in the first cycle where the proof depends on the reset state. The
row counts as proved equivalent only when ``dprove`` reports the networks
equivalent, or the miter unsatisfiable once simplified. A proof that finds
them not equivalent, does not decide or runs out of time fails the row
like a survivor. Each proof was also run on a row of its unit that a bench
or case kills, and reported that copy as not equivalent: rows 48 and 61
for ``stream_issue_synth`` and ``dma_wr_tile_check``, 105 for
``sched_free_slot``, 132 for ``padd_steps_canonical``, 125 for
``msm_dma_write_response``, 154 for ``msm_ctrl_stop`` and 162 for
``msm_csr_synth``. The proofs of rows 140 to 142 compare designs that
synthesis reads as the same, and no copy was run against them that
differs.

.. list-table::
   :header-rows: 1

   * - Proof
     - Row
     - Design compared
     - Parameters
   * - ``bitrev_halt``
     - 62
     - ``bnt_seq_bitrev`` in ``bnt_proof_bitrev``, reset in the first
       cycle, with pass sizes above ``LOG_ONCHIP``, done events only for
       accepted requests, and the slot, addresses and done index and
       address fields at zero
     - ``LOG_ONCHIP`` 4, ``FIELD_W`` 16
   * - ``queue_ring_size``
     - 64
     - ``bnt_csr`` and ``bnt_cmd_queue`` connected as in ``bnt_top``
       (``bnt_proof_queue``), reset in the first cycle, with descriptor
       beats only after an accepted fetch, results only for jobs handed
       over, status write done events only after an accepted status write,
       descriptors holding their control field alone and APB write data
       its three lowest bits
     - ``LANES`` 1, ``LOG_ONCHIP`` 4, ``FIELD_W`` 16
   * - ``stream_issue_synth``
     - 49
     - ``bnt_twiddle_stream``
     - ``LOG_ONCHIP`` 4, ``FIELD_W`` 16
   * - ``dma_wr_tile_check``
     - 95
     - ``bnt_dma_wr``
     - ``LOG_ONCHIP`` 4, ``FIELD_W`` 16
   * - ``mul_adder_blocks``
     - 140
     - ``bnt_mul_adder``
     - ``WIDTH`` 256
   * - ``twiddle_ram_synth``
     - 141
     - ``bnt_twiddle_ram``
     - ``LANES`` 4, ``LOG_ONCHIP`` 4, ``FIELD_W`` 16
   * - ``twiddle_synth``
     - 142
     - ``bnt_twiddle``
     - ``LANES`` 1, ``LOG_ONCHIP`` 4, ``FIELD_W`` 16
   * - ``sched_free_slot``
     - 107
     - ``bnt_msm_sched``
     - ``FIELD_W`` 8, ``MODULUS`` 251, ``WINDOW_BITS`` 4,
       ``WINDOWS_PER_PASS`` 1
   * - ``padd_steps_canonical``
     - 127, 130
     - ``bnt_msm_padd_steps`` in ``bnt_proof_padd_steps``, with every
       coordinate and product below the modulus, and the operands and the
       sum compared only with their valids
     - ``FIELD_W`` 12, ``MODULUS`` 13, ``CURVE_B`` 2, ``MUL_LATENCY`` 1
   * - ``msm_dma_write_response``
     - 122
     - ``bnt_msm_dma`` in ``bnt_proof_msm_dma``, with a write response
       only while the write is in flight and its address and data have
       left, as the DMA asserts (``a_b_expected``)
     - ``FIELD_W`` 64
   * - ``msm_ctrl_stop``
     - 149
     - ``bnt_msm_ctrl``
     - ``FIELD_W`` 8, ``PASSES`` 2
   * - ``msm_csr_synth``
     - 163
     - ``bnt_msm_csr``
     - ``FIELD_W`` 64

Rows 49, 95, 141 and 142 change only checks that synthesis does not see
(the factor stream's ``issue_valid_r`` feeds only simulation checks, row 95
weakens the ``tile_request`` assertion of the write DMA, row 141 adds lane
pairs of a lane with itself and with lane -1 to the bank conflict
assertion of the twiddle RAM, and row 142 clears the twiddle unit's
record of pending table entries on a product tag that is not valid). Their
proofs show that the synthesized logic is unchanged, not that the checks
still hold. Row 140 changes the width test of the adder's first block, and
the two tests differ only at widths that need a single stage, where the
first block is the whole width, so every adder of the multiplier
elaborates as before. The MSM proofs are described in the Bandoneon MSM
engine test plan, section Deliberate test bugs.

Faults placed by hand are kept apart from the draws in
``mutants/directed.csv``, which has the columns of the table and a reason
for each row. ``make mutants`` runs them with the drawn rows.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Test
   * - ``d1``
     - the sequencer's wait for an earlier job's writes to the same
       destination (``st_go`` in ``bnt_seq_resident.sv``) is removed
     - ``case:dst_overtake_wreorder``
   * - ``d2``
     - the command queue keeps a descriptor fetch offered after
       ``CTRL.ENABLE`` falls (``o_dfetch_valid``)
     - ``case:queue_disable_fetch_w16``
   * - ``d3``
     - the command queue writes its kept status words while it is still
       disabled (``swr_resume``)
     - ``case:queue_status_kept_w16``
   * - ``d4``
     - the MSM queue offers its descriptor fetch in the cycle in which
       the enable has fallen (``o_desc_valid``)
     - MSM ``case:fetch_stop_sweep``
   * - ``d5``
     - the MSM queue offers the kept word of a failed status write before
       it is enabled again (``o_status_valid``)
     - MSM ``case:queue_error_status``

Rows ``d2`` to ``d5`` were placed because no drawn row lies on the logic
that keeps the outcomes behind a failed status write or gates the
descriptor fetch with the enable. A fault that set the NTT queue's
``report_armed_r`` without the enable low survived
``queue_status_kept_w16`` and was not added. The queue error clears
``CTRL.ENABLE`` in the cycle after the failed status write, so the
dropped term only removes a cycle in which the resume cannot happen.

Rows are drawn at about one for every 100 lines of logic (non-blank,
non-comment lines) of each unit. A file belongs to the first unit whose
pattern in ``mutants/mutants.py`` matches it, so a new file in
``rtl/seq`` joins the sequencer. Later draws only add rows, and a row
leaves the table only when it does not build or its line is gone. A row
that leaves is kept with its reason in ``mutants/left.csv``.

.. list-table::
   :header-rows: 1

   * - Command
     - Effect
   * - ``mutants.py count``
     - lines of logic, rows and rows still due per unit, and any RTL file
       that belongs to no unit
   * - ``mutants.py draw UNIT COUNT``
     - draws lines of the unit with ``shuf`` from a seeded byte stream and
       adds rows without a test (``--files`` limits the draw to some files)
   * - ``mutants.py draw-due``
     - draws the rows still due in every unit
   * - ``mutants.py follow``
     - moves each row to the line that now holds its old text, in its own
       file and then in the other files of its unit, taking the nearest
       match to the old line number, and moves the rows whose text is
       gone to ``mutants/left.csv``, printing each
   * - ``make mutants-seek``
     - for every row without a test, tries the unit benches of its unit
       from the cheapest, then the top-level cases from the shortest, and
       writes the first test that kills it
   * - ``make mutants``
     - runs every row against its test

Units are control or datapath logic, and at least half of the rows fall
in control logic.

.. list-table::
   :header-rows: 1

   * - Unit
     - Kind
     - Files
     - Benches tried first
   * - ``fourstep``
     - control
     - ``seq/bnt_seq_fourstep*.sv``
     - none
   * - ``bitrev``
     - control
     - ``seq/bnt_seq_bitrev.sv``
     - ``test-reversal-*``
   * - ``seq``
     - control
     - the other files of ``seq/``
     - none
   * - ``cmd_queue``, ``csr``, ``top``
     - control
     - ``cmdq/``, ``csr/``, ``bnt_top.sv``
     - none
   * - ``dma``
     - control
     - ``dma/``
     - ``test-dma-*``, ``test-reversal-*``
   * - ``agen``
     - control
     - ``agen/``
     - ``test-agen-*``
   * - ``common``
     - control
     - ``common/``
     - ``test-reversal-*``, ``test-agen-*``
   * - ``mul``
     - datapath
     - ``mul/``
     - ``test-mul-*``
   * - ``lane``
     - datapath
     - ``lane/``
     - ``test-lane-*``
   * - ``stream``
     - datapath
     - ``twiddle/bnt_twiddle_stream.sv``
     - ``test-twiddle-*``
   * - ``twiddle``
     - datapath
     - the other files of ``twiddle/``
     - ``test-twiddle-*``
   * - ``spad``
     - datapath
     - ``spad/``
     - ``test-agen-*``, ``test-reversal-*``
   * - ``pkg``
     - datapath
     - ``bnt_pkg.sv``
     - none
   * - ``msm_sched``
     - control
     - ``msm/bnt_msm_sched.sv``, ``msm/bnt_msm_buckets.sv``
     - ``test-msm-sched-*``
   * - ``msm_reduce``
     - control
     - ``msm/bnt_msm_reduce*.sv``
     - ``test-msm-reduce-*``
   * - ``msm_stream``
     - control
     - ``msm/bnt_msm_dma.sv``, ``msm/bnt_msm_loader.sv``
     - ``test-msm-stream-*``
   * - ``msm_padd``
     - datapath
     - ``msm/bnt_msm_padd*.sv``
     - ``test-msm-padd-*``
   * - ``msm_recoder``
     - datapath
     - ``msm/bnt_msm_recoder.sv``
     - ``test-msm-recoder-*``
   * - ``msm_control``
     - control
     - the other files of ``msm/``
     - ``test-msm-recoder-4-1-fff1``, ``test-msm-sched-c4k1``, which
       reach the package's constant functions, then the MSM cases

The MSM units were drawn once their own benches passed: rows 104 to 135
for ``msm_sched``, ``msm_reduce``, ``msm_stream``, ``msm_padd`` and
``msm_recoder`` (``mutants.py draw-due`` with seed 1), 23 of them in
control logic. Their tests were sought among the unit benches alone
(``mutants.py seek`` with ``--benches-only``), and row 131 did not build
and left the table. ``mutants.py run`` on the 31 remaining rows with two
jobs took 196 s (344 s of CPU): 25 killed and 6 without a test. Row 108
stops every read of the bucket RAM, and the scheduler bench then waited
without end for its read-back, so the read-back of each bucket now fails
after 64 cycles and ``test-msm-sched-c4k1`` kills the row (7 s alone).
The other five (104, 107, 122, 127 and 130) change nothing that a bench
can see. Row 104 is killed by the width check of the scheduler's own lint
(``lint-msm-accum-bnt_msm_sched``), and the other four are proved
equivalent at narrow parameters (see the table of proofs). Row 136
replaces row 131 in the point adder and is killed by ``test-msm-padd-64``.

The rows of ``msm_control`` were drawn once the MSM top-level cases could
run as the test of a row: rows 144 to 158 (``mutants.py draw-due`` with
seed 1), and rows 159 to 161 after the reducer's sequencer was split into
more files. The same draw added rows 137 to 143 to NTT units whose logic
had grown past their share: two in ``fourstep``, one each in
``cmd_queue``, ``mul`` and ``pkg``, and two in ``twiddle``. Their tests
were sought among the unit benches, the 22 NTT cases of the earlier
seek with nine more that keep several jobs in flight, and the MSM cases. Row 139 lets the
descriptor queue take a fetch as sent without the read DMA's ready, and no
case had a fetch meet a stalled read address, so ``desc_fetch_ar_stalls``
was added for it. Rows 140 to 142 and 149 are proved equivalent, and rows
152 and 154 are waived. The MSM rows are described in the Bandoneon MSM
engine test plan, section Deliberate test bugs. Since the MSM rows are in
the table, ``make mutants`` runs them with the others.

``mutants.py run`` with one job on rows 137 to 158 and on the five MSM
rows that had been unresolved took 908 s (993 s of CPU, the runs of their
tests on the unchanged tree included), on a machine shared with other
long runs: 17 killed, 8 proved equivalent, and rows 152 and 154 survived
on their waivers. Rows 159 to 161 took 52 s (48 s of CPU) and were all
killed. The proofs among them took from a few seconds (``msm_ctrl_stop``,
``mul_adder_blocks``) to about 190 s of CPU (``twiddle_synth``). The
whole of ``make mutants`` was not run again.

The command queue was then changed to keep the outcomes of jobs behind a
failed status write and to withdraw a descriptor fetch not yet taken when
``CTRL.ENABLE`` falls. ``mutants.py follow`` moved rows 20, 21, 22, 64 and
139 to their new lines, and ``mutants.py count`` found no row due in
``cmd_queue`` (488 lines of logic, five rows). ``queue_status_error`` was
regenerated for the kept status words, and ``queue_status_kept_w16`` and
``queue_disable_fetch_w16`` were added. The MSM queue was changed in the
same way, and its rows are described in the Bandoneon MSM engine test
plan, section Deliberate test bugs.

``mutants.py run`` with the arguments of ``make mutants``, one job and
``--ids`` took the five rows of ``cmd_queue``, the 16 rows of
``msm_control`` and directed rows ``d2`` to ``d5`` on the RTL with both
queue changes. The run took 389 s (604 s of CPU, the runs of their tests
on the unchanged tree included).

.. list-table::
   :header-rows: 1

   * - Outcome
     - Rows
   * - killed
     - 20, 21, 22, 139, ``d2`` and ``d3`` of the NTT engine, and 144 to 146,
       148, 150, 151, 153, 155, 157, 158, 161, 162, ``d4`` and ``d5`` of
       the MSM engine
   * - proved equivalent
     - 149, 163
   * - passed on a waiver
     - 152, 154
   * - proof not decided
     - 64

Rows 21, 22, 64 and 139 had been run once before on the changed queue,
with the earlier ``queue_status_error``, and gave the same outcomes. Row 20
was not run then, because its case had not yet been regenerated for the
kept status words.

``make mutants MUTANT_JOBS=1`` then ran every row of the table and of
``mutants/directed.csv`` on the same RTL, 145 rows in 1,116 s (1,717 s of
CPU), and passed.

.. list-table::
   :header-rows: 1

   * - Outcome
     - NTT rows
     - MSM rows
   * - killed
     - 84, ``d1`` to ``d3`` among them
     - 44, ``d4`` and ``d5`` among them
   * - proved equivalent
     - 49, 95, 140, 141, 142
     - 107, 122, 127, 130, 149, 163
   * - passed on a waiver
     - 29, 83
     - 152, 154
   * - proof not decided, listed as unresolved
     - 62, 64
     -

After a change that moves lines or adds files, the table is brought up to
date by this sequence, which changes nothing when nothing is due:

.. code-block:: sh

   python3 mutants/mutants.py follow
   python3 mutants/mutants.py draw-due
   make mutants-seek
   make mutants

A row that ``follow`` reports as gone leaves the table. A row that
``mutants-seek`` cannot kill keeps an empty test and fails ``make
mutants`` until a new case kills it, a proof shows it equivalent or it is
waived.

A seek over every case first runs all of them on the unchanged tree, the
longest first, which takes long (one such attempt had finished 8 of 126
cases after 8 minutes at four jobs). A new draw is therefore first sought
against the unit benches and a short list of cases, which
``mutants.py seek`` takes as ``--cases`` (and MSM cases as
``--msm-cases``) beside the arguments of ``make mutants-seek``. Rows 79 to 102 were sought against 22 cases that
each ran under 30 s on the unchanged tree: ``reg_map_w16_o4_l1``,
``registers``, ``interrupt``, ``bad_root_w16``, ``non_canonical_w16``,
``sweep_w16_o6_l1``,
``axi_write_error``, ``axi_read_error``, ``bad_desc``, ``non_canonical``,
``fs_o4_w16_l1``, ``fs_o6_w16_l4``, ``fs_coset_o6_w16_l4``,
``fs_l0_o6_w16_l2``, ``pw_chunks_w32_o6_l4``, ``coset_mix_w16_l1``,
``two_err_reads``, ``two_err_read_write``, ``fse_two_err_col_reads``,
``dst_overtake_wreorder``, ``fs_bad_root`` and ``mixed_stream``. All of
these rows but 83, 95 and 98 were killed there. Row 95 lies in an
assertion and has a proof. Row 83 also survived 12 cases of the resident
path (``random_w16_o6_l2``, ``random_w64_o5_l4``, ``ring_wrap``,
``small_rings``, ``pointwise_chain``, ``append_while_busy``,
``same_dst_order``, ``overlap_in_job``, ``sweep_w64_o4_l4``,
``reset_traffic``, ``abort`` and ``disable_in_flight``) and is waived with
its reason.

Rows 71 and 98 did not compile and left the table. Row 98 inverted the row
split of the RAM wrapper's macro branch, which fails to compile in the
macro builds, the only ones that build that branch. Its replacement, row
103, is killed by ``test-reversal-4``, the first bench that a seek tries.
Rows 3 and 33 change the width of a port in the multiplier and leave every
product unchanged, and only the width check of ``lint-narrow`` fails on
them. Row 3 left the table when the multiplier's Karatsuba leaves were
rewritten and its line was gone.

An earlier run of ``make mutants MUTANT_JOBS=4`` took the 84 rows of the
table and the directed row, in 886 s (1,686 s of CPU).

.. list-table::
   :header-rows: 1

   * - Outcome
     - Rows
   * - killed
     - 78 rows of the table, and directed row ``d1``
   * - proved equivalent
     - 49, 95
   * - passed on a waiver
     - 29
   * - proof not decided
     - 62
   * - proof found the designs different
     - 64
   * - no test named
     - 83

The target failed in that run on rows 62, 64 and 83. The table names
``case:mixed_stream`` for row 83, which it survives, and its waiver stands
beside that of row 29. Rows 62 and 64 are described in the gaps below.
After their proof wrappers were narrowed, the two rows were run again
alone (``mutants.py run --ids 62`` and ``--ids 64``), and both proofs
ended undecided, in 129 s and 458 s. The whole target was not run again.

Continuous integration
----------------------

CI runs ``.ci/run`` in a clean clone with an empty ``HOME``. It installs
the Python packages in a virtual environment under ``BUILD`` and runs
``make check``, which starts ``lint``, ``elab``, ``test``, ``formal``,
``formal-sim``, ``coverage`` and ``mutants`` in one make with a job slot
per core. The aim is a pass within half an hour on eight cores.

Make starts the jobs of its goals in the order they are named. The check
therefore names the steps that run longest first: the mutants, coverage,
the top-level cases of both engines, the point adder's two Verilator
lints, the Verilator lint of the narrow MSM top level, the model
self-checks and the proofs. The many short lints, unit benches and proof
simulations fill the remaining slots. The three pools take their workers
beside the job slots, half of the cores each for the top-level cases
(``TOP_JOBS``, for each top-level target), the mutants (``MUTANT_JOBS``) and
each engine's coverage (``COVERAGE_JOBS``). The machine is therefore
oversubscribed at the start, which costs little in throughput, and the
pool that finishes last still has workers once the others have ended.

``dv/run_top.py`` takes a case's generation, its build (for Verilator)
and its run as separate tasks of one pool. A parameter set is built as
soon as its first case is generated, and its cases run as soon as that
build is done, so no case waits for the slowest generation or build of
the whole set. At every step the case with the longest run goes first,
judged by its CPU time in the last run into the same folder, or else by
its cycle watchdog times lanes and field width. Without a build step each
run compiles its own design, because the simulator keeps nothing in its
cache folder for these builds (the folder stayed empty, and a second
compile of the MSM top level took the same 5 s of CPU as the first), so
the runs of a parameter set do not wait for each other.

Step figures
~~~~~~~~~~~~

The figures below were measured one step at a time, each in its own
``BUILD`` folder and with at most two jobs, while other runs kept the
load average of the eight-core machine between 35 and 50. CPU time is
user plus system time from ``/usr/bin/time``. Under that load a step on
one core took two to seven times its CPU time in wall time.

.. list-table::
   :header-rows: 1

   * - Step
     - Before
     - After
     - Make target
   * - model self-checks, 351 tests
     - 231 s of CPU, 262 s on one core
     - unchanged
     - ``make test-model``
   * - MSM model self-checks, 163 tests
     - 10 s of CPU, 21 s
     - unchanged
     - ``make test-msm-model``
   * - point adder lint, Verilator at 64 bits (whole adder)
     - 156 s of CPU, the first of four commands in one recipe
     - the same, beside the 384-bit run and started first
     - ``make lint-msm-padd-64``
   * - point adder lint, Verilator at 384 bits (logic outside the
       multipliers)
     - 365 s of CPU, the second command of that recipe
     - the same, beside the 64-bit run and started first
     - ``make lint-msm-padd-steps``
   * - point adder lint, slang at 384 and 64 bits
     - 7 s of CPU
     - unchanged
     - ``make lint-msm-padd-slang``
   * - point adder lint, all four commands
     - 528 s of CPU, one after the other
     - 506 s of CPU, 8 min 29 s with ``-j2``, load 25 to 35
     - ``make lint-msm-padd``
   * - multiplier lint at 384 bits
     - 55 s of CPU, 60 s
     - unchanged
     - ``make lint-mul-384``
   * - MSM top level at 64 bits, Verilator
     - 155 s of CPU, 18 min 24 s
     - the same, started first
     - ``make lint-msm-narrow``
   * - MSM top-level cases, 59 cases, ``TOP_JOBS=2``
     - 940 s of CPU, 15 min 41 s, load 40 to 45
     - 1,143 s of CPU, 21 min 14 s, load 47 to 50, on later RTL
     - ``make test-msm-top``
   * - NTT top-level cases, ``TOP_JOBS=2``
     - the first 38 cases, the longest by the estimate, 1,606 s of CPU,
       when the run was stopped
     - not measured
     - ``make test-top``
   * - deliberate test bugs of the reducer, rows 109 to 117, one job
     - 44 s of CPU, 169 s
     - unchanged
     - ``mutants/mutants.py run --ids``

The two runs of the MSM top-level cases do not show what the scheduling
change is worth. The second ran under a higher load and on RTL that had
changed in the queue, loader, register block and scheduler in between,
and both CPU time and wall time rose. The same 59 cases passed in both.

Of the model self-checks, four tests take 138 s of the 262 s. They
generate the scripts of the three three-pass cases at ``LOG_ONCHIP`` 10
(48, 29 and 25 s) and of ``fs_perf_2p20`` (37 s), which ``make test-top``
generates again for its own runs. The tests were left as they are,
because the target starts among the first and, at 262 s on one core, is
expected to end long before the pools.

The coverage builds, ``make formal``, ``make formal-sim`` and the whole
``make mutants`` were not measured step by step here. Their last figures
are given in their own sections.

``.ci/run`` in a clean clone with an empty ``HOME``, on the 8-core machine
with no other run, passed in 18 min 24 s after the change of both
descriptor queues. The runs took 1,175 s of processor time for the NTT
top-level cases, 563 s for the MSM top-level cases, 60 s for the
full-width MSM case, and 1,554 s (845 s of wall-clock time) for the
deliberate test bugs. The two runs before it, on the RTL before that
change, took 32 min 48 s and 32 min 43 s, with 2,661 s and 1,215 s for the
top-level cases of the two engines. The cause of the difference was not
established. Other runs repeated on this machine also took a fraction of
their recorded wall times (``make test-release`` 2 min 26 s against
23 min 5 s).

After the multiplier testbench was given its latency target, ``.ci/run``
passed in 27 min 37 s in the same way, with the same results. Its runs
took 2,108 s of processor time for the NTT top-level cases, 1,059 s for
the MSM top-level cases, 107 s for the full-width MSM case and 2,384 s
(1,335 s of wall-clock time) for the deliberate test bugs. The change adds
seconds of simulation, and the top-level cases took nearly twice the
processor time of the run before on the same RTL. The cause was not
established.

On the tree with every unit laid out and ``make pnr`` extended,
``.ci/run`` passed in 30 min 7 s, with the same results, beside the
last equivalence proofs and gate-level runs of a ``make pnr``. Its runs
took 2,076 s of processor time for the NTT top-level cases, 1,077 s for
the MSM top-level cases, 107 s for the full-width MSM case and 2,519 s
(1,515 s of wall-clock time) for the deliberate test bugs. The tree
before it passed in 16 min 28 s beside one equivalence proof.

Long runs
---------

Jobs of more than a few million cycles run as make targets outside ``make
check``. Each target runs a JSON case in ``dv/tests/cases/long``, which
``dv/model/long_case.py`` turns into a script. The testbench fills the
source from a seed, sampled outputs of the main job are compared with
direct evaluation of the transform in Python integers, and a round trip in
place is compared with the seeded source regenerated in the testbench.
The descriptor and status of every job are checked as well.

.. list-table::
   :header-rows: 1

   * - Target
     - Build
     - Jobs
   * - ``test-long-2p24``
     - 4 lanes, ``LOG_ONCHIP`` 12, ``FIELD_W`` 256
     - an N=2 job, a 2^24-point forward job, then the inverse job in place
       with the round trip
   * - ``test-long-2p24-w64``
     - 4 lanes, ``LOG_ONCHIP`` 12, ``FIELD_W`` 64
     - an N=2 job and a 2^24-point forward job
   * - ``test-long-2p24-coset-l0-w64``
     - 4 lanes, ``LOG_ONCHIP`` 12, ``FIELD_W`` 64
     - a 2^24-point inverse coset job in layout 0, then the forward coset
       job in place with the round trip
   * - ``test-long-2p24-coset-l0-w64-inverse``
     - 4 lanes, ``LOG_ONCHIP`` 12, ``FIELD_W`` 64
     - the inverse coset job of ``test-long-2p24-coset-l0-w64`` alone,
       with every output compared
   * - ``test-long-2p24-coset-l0-w64-forward``
     - 4 lanes, ``LOG_ONCHIP`` 12, ``FIELD_W`` 64
     - the forward coset job of ``test-long-2p24-coset-l0-w64`` in place,
       on a destination loaded with the computed inverse, with the round
       trip
   * - ``test-long-2p16-coset-l0-w64``
     - 4 lanes, ``LOG_ONCHIP`` 8, ``FIELD_W`` 64
     - the jobs of ``test-long-2p24-coset-l0-w64`` at 2^16 points, also
       three passes
   * - ``test-long-3pass``
     - 4 lanes, ``LOG_ONCHIP`` 11, ``FIELD_W`` 32
     - three 2^20-point cases, each with the round trip in place: a forward
       job in layout 1 (``long_2p20_o11_w32``), an inverse job in layout 0
       (``long_2p20_l0_o11_w32``) and an inverse coset job in layout 1
       (``long_2p20_coset_o11_w32``)
   * -
     - 4 lanes, ``LOG_ONCHIP`` 12, ``FIELD_W`` 32
     - two 2^22-point cases without a round trip: an inverse job in layout
       0 (``long_2p22_l0_o12_w32``) and an inverse coset job in layout 1
       (``long_2p22_coset_o12_w32``)
   * - ``test-long-2p20-w256``
     - 4 lanes, ``LOG_ONCHIP`` 12, ``FIELD_W`` 256
     - the 2^20-point forward job of the utilization target
   * - ``test-long-2p21-coset``
     - 4 lanes, ``LOG_ONCHIP`` 12, ``FIELD_W`` 32
     - a 2^21-point inverse coset job, then the forward coset job in place
       with the round trip
   * - ``test-long-2p20-coset-perf``
     - 4 lanes, ``LOG_ONCHIP`` 12, ``FIELD_W`` 32
     - a 2^20-point inverse coset job with the performance counters

Every size above 2^(2 x ``LOG_ONCHIP`` - 3) takes three passes, so all the
cases of ``test-long-3pass`` and ``test-long-2p24-coset-l0-w64`` are
three-pass jobs. The three-pass layout 0 and coset jobs at ``LOG_ONCHIP``
10 are in ``make check`` (``fs_l0_o10_w32_l4_3p`` and
``fs_coset_o10_w32_l4_3p``, a forward job and its inverse at 2^18 points
each, checked element by element against the model). The two cases with
their script generation took 4 min 30 s of processor time (``make
test-top`` with ``TOP_CASES`` set to them). Each has two jobs of 2^18
points, one fewer than ``fs_o10_w32_l4_3p``, which is also in ``make
check``.

The two jobs of ``test-long-2p24-coset-l0-w64`` take hours each, so they
can also run at once as two targets. Both use the inverse coset transform
of the seeded source computed by ``dv/model/ntt_inverse.c``, which works
in 64-bit words with 128-bit products and transforms by decimation in
frequency, unlike the model, and therefore takes fields up to 64 bits.
``make test-model`` compares it with the model at 2 to 256 points at 16,
32 and 64 bits, with and without a coset. The generator of the long cases
runs it and writes its output beside the script. The inverse half
compares the whole destination with that output (the testbench command
``checkfile``), and the forward half loads it as its source
(``loadfile``), checks six elements of it against direct evaluation, runs
the forward coset job in place and compares the result with the seeded
source. Each half has its own output folder and runs on ``LONG_THREADS``
threads (2 unless given).

The targets run in the simulator. With ``LONG_SIM=verilator`` they run on
a Verilator build of the same testbench with assertions on, with
``VLT_THREADS`` threads (4 unless given). ``LONG_OUT`` sets the output
folder, ``LONG_JOBS`` the number of cases run at once, and the testbench
prints a progress line every ``LONG_PROGRESS`` cycles (one million unless
given), so a run that is stopped still tells how far it got.

Long-run results
~~~~~~~~~~~~~~~~

The runs below ran in the simulator on the release RTL unless the row
says otherwise, on an 8-core machine shared with layout and other runs
(load average 1 to 35). Wall time is that of the simulator alone, from
start to exit, including its compile. The cycles of a long case run from
the ``RING_HEAD`` write of a job to its status write. Those of the two
``fs_*`` cases run from before the first ``RING_HEAD`` write to the end of
the wait for both jobs. ``make test-long-3pass LONG_JOBS=2`` ended with 5
passed, 0 failed in 17 min 28 s, two cases at a time. The cycle counts of
every case equal those of the runs on the RTL before release 1.0.

.. list-table::
   :header-rows: 1

   * - Target, case
     - Cycles
     - Wall time
     - Outcome
   * - ``test-long-2p16-coset-l0-w64``, current RTL
     - 424,553 (inverse), 424,530 (forward), as on the release RTL
     - 1 min 49 s (1 min 44 s on the release RTL)
     - passed, 25 checks
   * - ``make test``, ``fs_coset_o10_w32_l4_3p``
     - 2,038,986 (both jobs)
     - 3 min 37 s
     - passed, 655,389 checks
   * - ``make test``, ``fs_l0_o10_w32_l4_3p``
     - 2,576,409 (both jobs)
     - 3 min 47 s
     - passed, 655,389 checks
   * - ``test-long-3pass``, ``long_2p20_o11_w32``
     - 3,805,481 (forward), 3,808,096 (inverse)
     - 2 min 43 s
     - passed, 25 checks
   * - ``test-long-3pass``, ``long_2p20_l0_o11_w32``
     - 4,957,674 (inverse), 4,960,977 (forward)
     - 3 min 54 s
     - passed, 25 checks
   * - ``test-long-3pass``, ``long_2p20_coset_o11_w32``
     - 3,996,944 (inverse), 3,995,871 (forward)
     - 4 min 0 s
     - passed, 25 checks
   * - ``test-long-3pass``, ``long_2p22_coset_o12_w32``
     - 16,507,211
     - 8 min 26 s
     - passed, 19 checks
   * - ``test-long-3pass``, ``long_2p22_l0_o12_w32``
     - 20,046,432
     - 7 min 19 s
     - passed, 19 checks
   * - ``test-long-2p20-w256``, current RTL
     - 2,923,586, as on the release RTL
     - 47 min 33 s (8 min 7 s on the release RTL, under a lower load)
     - passed, 20 checks
   * - ``test-long-2p21-coset``, current RTL
     - 6,625,829 (inverse), 6,622,440 (forward), as on the release RTL
     - 8 min 44 s (5 min 2 s on the release RTL)
     - passed, 25 checks
   * - ``test-long-2p20-coset-perf``, current RTL
     - 3,187,544, as on the release RTL
     - 4 min 26 s (1 min 47 s on the release RTL, under a lower load)
     - passed, 19 checks
   * - ``test-long-2p24-w64``
     - 63,838,018 (forward), after 430 (N=2 job)
     - 51 min 5 s
     - passed, 26 checks (the N=2 job, the status and six sampled outputs)
   * - ``test-long-2p24-coset-l0-w64-inverse``
     - 86,378,426
     - 2 h 10 min 26 s
     - passed, 20 checks (the status, six sampled outputs and all 2^24
       outputs against ``dv/model/ntt_inverse.c``)
   * - ``test-long-2p24-coset-l0-w64-forward``
     - 86,371,210
     - 2 h 11 min 30 s
     - passed, 13 checks (six loaded elements against direct evaluation,
       the status, and the round trip over all 2^24 elements)
   * - ``test-long-2p24``, unfinished, RTL before release 1.0
     - 430 (N=2 job), then 41 million of the 2^24-point forward job when
       the run was stopped, 3 h 17 min after its start
     - not finished
     - N=2 job passed, no check failed up to that point
   * - ``test-long-2p24-coset-l0-w64``, unfinished, RTL before release 1.0
     - 86,378,426 (inverse), then 18 million of the forward job when the
       run was stopped, 2 h 57 min after its start
     - not finished
     - inverse job DONE and its six sampled outputs equal to direct
       evaluation, no check failed up to that point

The two halves of ``test-long-2p24-coset-l0-w64`` ran at once, each on
one thread (``LONG_THREADS=1``), on the release RTL, before the
multiplier's modulus was widened to 384 bits. In both runs the simulator
reported an internal fault near cycle 57 million, started the run again
from the beginning without one of its optimizations, printed nothing
until it had passed the earlier point, and then went on to the end. The
wall times above include that repeat, so each run simulated about 143
million cycles in all, at about 18,000 cycles per second of wall time. The
generation of each script, with its six sampled outputs in Python and the
independent inverse transform, took about 1.5 minutes before that. The
inverse job took exactly as many cycles as in the earlier run of
``test-long-2p24-coset-l0-w64``.

Release runs on the current RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After release 1.0 each Karatsuba leaf operand of the multiplier was
changed to one sum of operand digits, for the 384-bit build, and the
256-bit build was padded to its latency of 34 cycles. The release checks
below were run again on that RTL, up to three at a time, on the 8-core
machine shared with other runs (load average 20 to 49). The change column
compares each result with the run on the release RTL before the change.
Wall time is that of the make call, measured by ``/usr/bin/time``.
``make synth`` ran on 2 threads (``JOBS=2``) and ``make synth-lane`` on
one, each layout with ``PNR_CORES=2``, each equivalence proof with
``EQUIV_THREADS=1`` and ``make test-release`` with ``JOBS=2``.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Change
     - Wall time
   * - ``make synth``
     - worst setup slack +184.0 ps, total negative slack 0, 1,579,062
       cells, 387,068 um^2
     - slack 48.4 ps more, 23,206 cells (1.5%) and 3,404 um^2 (0.9%) more
     - 5 min 38 s
   * - ``make synth-lane``
     - worst setup slack +711.3 ps, 297,966 cells, 46,697 um^2
     - slack 65.7 ps less, 4,565 cells (1.6%) and 673 um^2 (1.5%) more
     - 7 min 51 s, on one thread
   * - ``make pnr-bnt_mont_mul``
     - setup +1,039.8 ps (WC), hold +3.0 ps (BC), 258,685 cells, 72,812
       um^2 core at 53.2%, no router violation, every net routed
     - setup slack 177.8 ps less, hold slack 0.5 ps less, 6,917 cells
       (2.7%) and 1,709 um^2 of core (2.4%) more
     - 25 min 50 s
   * - ``make pnr-bnt_lane``
     - setup +1,010.4 ps (WC), hold +0.2 ps (BC), 331,848 cells, 93,300
       um^2 core at 53.4%, no router violation, every net routed
     - setup slack 174.8 ps less, hold slack 2.2 ps less, 3,902 cells
       (1.2%) and 1,331 um^2 of core (1.4%) more
     - 40 min 35 s
   * - ``make equiv-bnt_mont_mul``
     - proved equal to its RTL in 1,063 s
     - none in the outcome, 1,063 s on one thread against 133 s
     - 21 min 49 s
   * - ``make equiv-bnt_lane``
     - proved equal to its RTL in 394 s
     - none in the outcome, 394 s on one thread against 158 s
     - 10 min 39 s
   * - ``make formal-long``
     - ``seq.owners`` passed, bounded at depth 20
     - none in the outcome, 203 s against 814 s
     - 3 min 24 s
   * - ``make test-release``
     - 7 passed, 0 failed, 1,158 s of CPU in the runs
     - none
     - 23 min 5 s
   * - ``make test-long-2p20-w256``
     - 2,923,586 cycles, lane utilization 98.6%, butterflies only 89.7%,
       passed, 20 checks
     - none in the cycles or the utilization
     - 47 min 59 s
   * - ``make test-long-2p20-coset-perf``
     - 3,187,544 cycles, lane utilization 98.7%, butterflies only 82.2%,
       passed, 19 checks
     - none in the cycles or the utilization
     - 4 min 56 s
   * - ``make test-long-2p16-coset-l0-w64``
     - 424,553 and 424,530 cycles, passed, 25 checks
     - none
     - 1 min 51 s
   * - ``make test-long-2p21-coset``
     - 6,625,829 and 6,622,440 cycles, both jobs DONE, passed, 25 checks
     - none
     - 9 min 10 s

The lane's hold slack at the BC corner fell to +0.2 ps. It still meets
the target, but a small change of the lane's layout can take it below
zero.

The command queue was changed after these runs. The status words of the
jobs behind a failed status write are now kept, a descriptor fetch not yet
taken is withdrawn when the queue is disabled, and a job counts in flight
from the cycle after its fetch is taken. The synthesis of the full design
and the checks of the reduced top level were run again on that RTL, at a
load average of up to 21. ``make synth`` ran on 2 threads beside ``make
pnr-bnt_top`` with ``PNR_CORES=4``, then ``make equiv-bnt_top`` ran with
``EQUIV_THREADS=2`` beside ``make gls``, and both gate-level targets with
``GLS_JOBS=3``. The release simulations followed at a load average of 7
to 16. ``make test-long-2p20-w256`` ran first, and beside it the other
three long targets one at a time, then ``make test-release`` with
``JOBS=2``. The change column compares each result with the figure
before the queue change, which for ``make synth`` is the row above.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Change
     - Wall time
   * - ``make synth``
     - worst setup slack +136.7 ps, total negative slack 0, 1,578,711
       cells, 387,086 um^2
     - slack 47.3 ps less, 351 cells fewer and 18 um^2 more
     - 4 min 8 s
   * - ``make pnr-bnt_top``
     - setup +368.4 ps (WC) and +783.3 ps (BC), hold +14.4 ps (BC) and
       +43.8 ps (WC), 206,559 cells, 112,525 um^2 core at 33.5%, no router
       violation, every net routed
     - setup slack 69.6 ps more, hold slack 0.9 ps more, 1,948 cells
       (1.0%) more, the same core
     - 6 min 23 s
   * - ``make equiv-bnt_top``
     - proved equal to its RTL in 104 s, unknown RTL values as don't care
     - none in the outcome, 104 s against 328 s
     - 2 min 43 s
   * - ``make gls``
     - 4 passed, 0 failed
     - none
     - 33 s
   * - ``make gls-synth``
     - 4 passed, 0 failed
     - none
     - 37 s, with ``make synth-reduced`` on 2 threads
   * - ``make test-long-2p20-w256``
     - ``PERF_CYCLES`` 2,923,585, testbench window 2,923,582 cycles, lane
       utilization 98.6%, butterflies only 89.7%, passed, 20 checks
     - ``PERF_CYCLES`` 1 lower, none in the window or the utilization
     - 5 min 35 s
   * - ``make test-long-2p20-coset-perf``
     - ``PERF_CYCLES`` 3,187,543, lane utilization 98.7%, butterflies only
       82.2%, passed, 19 checks
     - ``PERF_CYCLES`` 1 lower, none in the utilization
     - 1 min 21 s
   * - ``make test-long-2p16-coset-l0-w64``
     - 424,553 and 424,530 cycles, passed, 25 checks
     - none
     - 29 s
   * - ``make test-long-2p21-coset``
     - 6,625,829 and 6,622,440 cycles, both jobs DONE, passed, 25 checks
     - none
     - 4 min 18 s
   * - ``make test-release``
     - 7 passed, 0 failed, 523,678 checks, 490 s of CPU in the runs
     - none
     - 2 min 26 s

The worst setup path of ``make synth`` is the APB read from
``i_paddr[7]`` to ``o_prdata[0]`` before and after the change, and only
the mapping of its address decode differs. ``make synth`` on the RTL
before the change gave +184.0 ps and 1,579,062 cells again, so the
synthesis is repeatable and the difference comes from the queue. The
worst setup path of the layout runs from ``i_rst_n`` to ``o_axi_arvalid``
at the WC corner, and the worst hold path at the BC corner runs from the
multiplier's ``u_pad_delay`` to the lane's ``u_post_delay``.

None of the gate-level cases has a failed status write or disables the
queue while a descriptor fetch waits. On the netlists the new paths of the
queue are therefore checked by the equivalence proof alone.

The cycles of the performance rows in both tables are ``PERF_CYCLES``. It
is now 1 lower, because a job is counted from its fetch on the read
address channel and no longer from the fetch decision, which came one
cycle earlier in these jobs. The testbench's own figures are unchanged.
They are the cycles from each ``RING_HEAD`` write to the status write, and
the window of the utilization check, which runs from the handshake of the
descriptor fetch to that of the status write response. The same two
targets on the RTL before the change gave ``PERF_CYCLES`` 2,923,586 and
3,187,544 again, with the same testbench figures. Lane utilization is
``PERF_LANE_OPS`` over four lanes, and butterflies only leaves out
``PERF_SCALE_OPS``. For the 2^20-point job at 256 bits both figures are
taken over the testbench window, and for the coset job, which has no
utilization check, over ``PERF_CYCLES``.

``make test-release`` on the RTL before the change, run again beside these
runs, passed the same checks in every case and printed the same cycle
figures. The simulator runs at its default thread count, and ``make
test-release`` took about 3.4 cores on average with ``JOBS=2``. The
machine was less loaded than for the first table, and the wall times are
far shorter.

Simulator speed
~~~~~~~~~~~~~~~

The long targets run in the simulator unless ``LONG_SIM`` is given,
because it was the faster of the two on the same case. Both ran
``test-long-2p16-coset-l0-w64`` (4 lanes, ``LOG_ONCHIP`` 8, ``FIELD_W`` 64)
and saw the same 849,110 cycles, job cycles and 25 passing checks.

.. list-table::
   :header-rows: 1

   * - Simulator
     - Threads
     - Wall time
     - Processor time
     - Cycles per second of wall time
   * - the simulator
     - its default
     - 69 s, with script generation and a warm compile cache
     - 52 s
     - about 12,300
   * - Verilator
     - 1
     - 266 s
     - 152 s
     - 3,186
   * - Verilator
     - 2
     - 221 s
     - 296 s
     - 3,849
   * - Verilator
     - 4
     - 189 s
     - 486 s
     - 4,495

The Verilator builds of this configuration took 6 to 8 minutes with 2 and
4 threads, and 52 minutes with one thread while the machine was at its
busiest. The Verilator build of the full 256-bit configuration was stopped
by the kernel for lack of memory after 37 minutes, at 2.4 GB, so Verilator
has no figure at ``FIELD_W`` 256.

In the long runs the simulator reached between 1,100 and 7,100 cycles per
second at ``FIELD_W`` 256 (``long_2p24``) and between 3,500 and 22,000 at
64 bits (``long_2p24_coset_l0_w64``), each taken over three million cycles
from the progress lines, and between 6,100 and 32,000 over whole 32-bit
cases of ``test-long-3pass``, the lower figures at the higher load. Over
the same hours the 64-bit run was 2.4 to 4.2 times as fast as
the 256-bit run. That ratio, applied to the 17,700 cycles per second of
the earlier ``test-long-2p24-w64`` run on a quieter machine, gives 4,200
to 7,400 cycles per second at 256 bits, so ``test-long-2p24``, about 128
million cycles, takes 5 to 8.5 hours there. ``test-long-2p24-coset-l0-w64``,
about 180 million cycles, takes about 3 hours at 17,700 cycles per second.
Both cycle counts are estimates from the 2^24-point forward job
(63,839,265 cycles), the bit-reversal pass (5,032 cycles per 2^12
elements) and the coset overhead of the 2^20-point job (9%).

Netlists
--------

The layout flow takes the reduced top level (one lane, ``LOG_ONCHIP`` 10,
``FIELD_W`` 64, modulus ``0x7ffffff900000001``) and five units on their
own. Two checks run on its netlists, outside ``make check``, after
``make pnr``.

``make equiv`` proves each routed netlist equal to its RTL, one block at a
time. The RAM macros are compared at their pins. The target fails unless
every block is proved, and a proof that ends without an answer within its
budget counts as a failure.

.. list-table::
   :header-rows: 1

   * - Block
     - Parameters
   * - ``bnt_mont_mul``
     - ``FIELD_W`` 256
   * - ``bnt_lane``
     - ``FIELD_W`` 256
   * - ``bnt_twiddle``
     - ``LANES`` 1, ``LOG_ONCHIP`` 8, ``FIELD_W`` 256
   * - ``bnt_dma_rd``, ``bnt_dma_wr``
     - ``LOG_ONCHIP`` 12, ``FIELD_W`` 256
   * - ``bnt_top``
     - the reduced top level

The references of the reduced top level and of the write DMA hold x
constants, so their proofs let the netlist take any value where the RTL
gives x. In the write DMA the reference holds x as the unused arm of the
store registers' data select, and whether that is the only source was not
traced.

``make gls`` runs the cases of ``dv/tests/cases/gls`` on the routed
netlist of the reduced top level, and ``make gls-synth`` on its synthesized
netlist. The netlist is simulated without delays, with the ASAP7 cell
models and the register-file models of ``dv/macros``, and every flip-flop
and macro word starts at X. The testbench is built with ``BNT_NETLIST``
defined, which connects the netlist without parameter overrides. The
model's expected values are the same as for the RTL.

.. list-table::
   :header-rows: 1

   * - Case
     - Content
   * - ``gls_resident``
     - a 2^10-point forward job in the scratchpad and an 8-point inverse
       job, with 0, 1 and P-1 in the source
   * - ``gls_fourstep_l0``
     - a 2^11-point forward four-step job in natural layout (LAYOUT 0),
       with its bit-reversal pass
   * - ``gls_reset_traffic``
     - a reset while two jobs run, an APB read in the first cycle after
       it, the registers' reset values, then a new ring and a job
   * - ``gls_errors``
     - a read error in the middle of a load, a bad root and an input not
       below the modulus, each followed by a job of another size, with the
       completion interrupt

In every case the testbench checks that ``o_pready``, ``o_pslverr``,
``o_irq``, the AXI valids and ``o_axi_bready`` and ``o_axi_rready`` are
known at each exit from reset, and counts as an error every later cycle in
which one of them is unknown.

Layout sign-off at both corners
-------------------------------

``make pnr-BLOCK`` lays out one block and then judges its reports. A block
fails on a negative setup or hold slack at the WC or the BC corner, a
router violation, an unrouted net, or a report or log line that the judge
cannot read. ``make pnr`` lays out every block, judges them all in one
table (``make pnr-report``), proves each routed netlist equal to its RTL
(``make equiv``) and runs the gate-level cases of both reduced top levels
on their synthesized and routed netlists, and fails if any of these
failed. ``make pnr-report`` and ``make pnr-report-msm`` judge the blocks
already laid out.

Every block below was laid out by one run of ``make pnr``, with its
default of four cores a block and one block at a time, in a clean clone of
this tree on an 8-core machine. ``make synth`` passed in a clean clone of
the same RTL and settings (1,304 s, beside other runs). Every block has no router violation and
every net routed. Slacks are in ps and wall times in minutes.

.. list-table::
   :header-rows: 1

   * - Block
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - Result
     - Wall time
   * - ``bnt_top``
     - +368.42
     - +783.32
     - +43.81
     - +14.38
     - met
     - 7.2
   * - ``bnt_mont_mul``
     - +1,039.78
     - +1,866.86
     - +29.41
     - +2.97
     - met
     - 5.9
   * - ``bnt_lane``
     - +1,010.41
     - +1,656.47
     - +13.22
     - +0.18
     - met
     - 6.8
   * - ``bnt_twiddle``
     - +767.84
     - +1,484.68
     - +40.79
     - +7.99
     - met
     - 7.8
   * - ``bnt_dma_rd``
     - +870.45
     - +1,077.37
     - +22.16
     - +14.66
     - met
     - 0.9
   * - ``bnt_dma_wr``
     - +857.82
     - +1,061.20
     - +32.16
     - +10.73
     - met
     - 0.9
   * - ``bnt_csr``
     - +569.01
     - +886.99
     - +21.12
     - +18.59
     - met
     - 0.7
   * - ``bnt_cmd_queue``
     - +837.95
     - +1,101.28
     - +27.52
     - +14.99
     - met
     - 1.1
   * - ``bnt_seq``
     - +525.49
     - +972.16
     - +50.48
     - +12.02
     - met
     - 1.5
   * - ``bnt_agen``
     - +96.08
     - +991.92
     - +42.67
     - +7.77
     - met
     - 1.8
   * - ``bnt_msm_top``
     - +288.97
     - +754.15
     - +21.71
     - +5.79
     - met
     - 10.1
   * - ``bnt_msm_csr``
     - +963.48
     - +1,075.76
     - +18.26
     - +14.49
     - met
     - 0.8
   * - ``bnt_msm_queue``
     - +772.35
     - +1,081.95
     - +20.22
     - +18.82
     - met
     - 0.7
   * - ``bnt_msm_ctrl``
     - +694.48
     - +946.71
     - +50.26
     - +21.59
     - met
     - 1.2
   * - ``bnt_msm_dma``
     - +210.52
     - +808.63
     - +59.07
     - +17.15
     - met
     - 1.8
   * - ``bnt_msm_loader``
     - +650.11
     - +936.95
     - +30.50
     - +19.07
     - met
     - 1.8
   * - ``bnt_msm_recoder``
     - +884.48
     - +1,044.02
     - +36.20
     - +14.54
     - met
     - 1.1
   * - ``bnt_msm_sched``
     - +609.74
     - +983.29
     - +65.99
     - +17.81
     - met
     - 2.0
   * - ``bnt_msm_buckets``
     - +1,512.17
     - +1,858.53
     - +55.87
     - +22.90
     - met
     - 1.1
   * - ``bnt_msm_reduce``
     - +548.53
     - +1,077.78
     - +14.20
     - +20.06
     - met
     - 3.4
   * - ``bnt_msm_padd_steps``
     - +2.25
     - +1,195.41
     - +38.89
     - +11.66
     - met
     - 16.3
   * - ``bnt_mont_mul_384``
     - +1,461.64
     - +1,742.68
     - +32.89
     - +13.37
     - met
     - 10.1

Every block met its layout targets. ``make pnr`` itself failed, because
the routed netlist of the MSM reduced top level was not proved equal to
its RTL: the checker stopped without an answer after 2,643 s, having found
no relation between its registers. The other 21 routed netlists
were proved, the NTT engine's in 2 to 176 s and the MSM engine's as the
MSM test plan gives, and every gate-level case passed: the four NTT
cases on the synthesized and on the routed reduced top level, and the MSM
case (168 checks) on both of its netlists. The run took 10,630 s, its last
proofs and gate-level runs beside ``.ci/run``.

The 384-bit multiplier missed hold at BC by 0.12 ps on one endpoint while
its hold was repaired to a margin of zero, and meets it with a margin of
20 ps (+13.37 ps). The point adder's steps missed setup at WC by 121 ps
with setup repaired to zero, and meet it with a setup margin of 150 ps
(+2.25 ps). The address generator missed hold by 272.9 ps at WC and
149.5 ps at BC with the flow's hold repair alone, and meets it with the
second repair.

The judge was shown to fail, outside the suite, on copies of a block's
reports with the hold slack at WC set to -0.3 ps and with the setup slack
at BC set to -4.0 ps (result "missed hold WC" and "missed setup BC", exit
1).

The point adder's bench judges every sum against the latency target of at
most 120 cycles (``PADD_LATENCY_TARGET``) as well as against
``PADD_LATENCY``, and the twiddle unit's bench judges every stage-table
build of a 2^12-point job against 6,144 cycles (``TWIDDLE_STAGE_BUDGET``),
the compute of a 2^12-point job at four lanes. Both were shown to fail
outside the suite: ``make test-msm-padd-64`` with the target at 88 cycles
and on a copy with ``PADD_LATENCY`` 125 (every sum above the target), and
``make test-twiddle-256-12`` with the budget at 4,351 cycles (4 builds
above it) and with the budget empty.

Gaps
----

The checks below are missing or partial. Each is given with its reason.

- The block never holds ``o_axi_rready`` or ``o_axi_bready`` low, so read
  data and write response stalls are not tested, the R and B stall
  counters are compared only at zero, and the ``stall rready`` bin is a
  known miss. The specification allows these stalls but does not require
  them.
- No 2^24-point job at ``FIELD_W`` 256 and no 2^24-point round trip in
  layout 0 has passed. ``make test-long-2p24``, estimated at 5 to 8.5
  hours in the simulator, and the forward round trip of ``make
  test-long-2p24-coset-l0-w64`` were stopped after about three hours each
  (section Long-run results). Both ran on the RTL before release 1.0 and
  were not repeated on the release RTL. The Verilator build at
  ``FIELD_W`` 256 ran out of memory, so Verilator has no speed figure
  there.
- Three-pass jobs at ``LOG_ONCHIP`` 11 and 12 run only in ``make
  test-long-3pass``, outside ``make check``, because the first three-pass
  size is 2^20 points at ``LOG_ONCHIP`` 11 and 2^22 at 12. These cases
  check six sampled outputs of the main job and, at ``LOG_ONCHIP`` 11, the
  round trip, not every element.
- Chunked pointwise jobs have no case at the three-pass sizes of
  ``LOG_ONCHIP`` 10 to 12. No such case has been written.
- The error cases aim a bus error at one pass by counting the beats that
  come before it, because the memory sees only the ports. The count
  assumes that every pass moves every element once.
- The block issues every data write with AWID 0 and every status write
  with AWID 1 (seen at the ports), and the write order mode keeps writes of
  one ID in order, so it cannot apply the data writes of two jobs out of
  order. The ``*_wreorder`` cases can therefore show a missing wait where
  it lets a read see old data, but not where it lets the writes of two
  jobs to one destination pass each other. The write order rules check the
  shared destination rule at the ports instead. Only
  ``dst_overtake_wreorder`` (two pairs) and ``same_dst_order`` with its
  variant (one pair) have jobs that the model can give rules to, and only
  the first holds the earlier job's responses back. In ``make test-top``
  its later jobs offered their first writes 7 cycles after the last
  response to the earlier job's range, which was held back by 2,500 and
  3,000 cycles. A copy of the design without the sequencer's check
  (directed row ``d1``) fails the case with two failed checks.
- The two-error cases place their rules by the order of batches seen at
  the ports (rows of 32 elements, column batches of 16 columns, row
  batches of four rows at ``LOG_ONCHIP`` 6 and 2^8 points), which the
  specification leaves free. A design that orders them otherwise fails the
  check that the first response was overtaken, and the rules must then
  move.
- No case has a descriptor fetch with different responses on its two
  beats, because the testbench memory gives one response to a whole
  burst.
- Rows 62 and 64 of the deliberate test bugs have neither a kill, a proof
  nor a waiver. They are listed with their reasons in
  ``mutants/unresolved.csv``, which ``make mutants`` reports without
  failing, and in the known issues of the README. By reading the RTL,
  neither fault can be seen at the block's ports or at its own unit's
  ports under the rules that the unit asserts on its inputs, so no case
  was written for either.
- Row 62 lets the bit-reversal scan step after the pass has halted. No
  request leaves while the pass is halted, the halt holds until the pass
  ends, the end of the pass and its status do not depend on the scan
  while it is halted, and the next pass restarts the scan. Its proof
  (``bitrev_halt``) now keeps the unit's input rules and holds the slot,
  the addresses and the done events' index and address fields at zero,
  which leaves 386 registers in the miter. ``dprove`` did not decide it
  in 117 s, nor in 154 s at a ``MAX_LOG_N`` of 5 instead of 6, ``pdr`` on
  its reduced miter reached frame 22 in 485 s without an answer, and
  ``bmc3`` found no difference within 20 cycles of reset in 300 s. Earlier, ``pdr`` on the reduced miter of the free wrapper ran
  for about 8 minutes, and 3 minutes after ``&scorr``, and decided
  nothing.
- Row 64 blocks descriptor fetches at a ring size of 1 instead of 0. The
  two terms differ only at a ring size of 0 or 1 while the fetch index
  differs from ``RING_HEAD``. A ``RING_SIZE`` write sets both to 0 and is
  taken only while the queue is disabled and nothing is in flight. The
  fetch index then moves only by a fetch, by the return of a fetch
  withdrawn when the enable falls, or by a restart from ``RING_TAIL``,
  which moves only when a status write completes. The proof with free
  inputs was reported to find the designs different in frame 19, and that
  difference needs a status write done event without a status write, which
  the queue asserts never to happen (``a_swr_done_expected``). Here the
  same proof ended undecided after 513 s, and ``bmc3`` on its miter
  reached frame 8 before it was stopped, so no trace was read. The proof
  now keeps the queue's input rules and narrows the data (see the table of
  proofs), which leaves 3,280 registers in the miter. ``dprove`` did not
  decide it in 412 s, and ``bmc3`` found no difference within 19 cycles of
  reset in 300 s. With APB write data of 16 bits the reduced miter had
  2,882 registers, and ``pdr`` on it reached frame 29 in 207 s without an
  answer. On the queue that keeps the outcomes behind a failed status
  write, the proof ended undecided in each of four runs, after 130 s to
  160 s with 3,282 registers in the miter, and ``pdr`` on the reduced
  miter of the last run (2,763 registers) reached frame 35 in 900 s
  without an answer.
- Row 83 is waived by reading the RTL alone. No proof of the sequencer
  with the address generator was attempted.
- Rows 152 and 154 of the MSM units are waived by reading the RTL alone.
  No proof of the MSM top level, or of the MSM controller with the loader,
  was attempted, and row 154 changes the timing of a pass by up to one
  cycle, so its copy is not equivalent cycle for cycle.
- The proof of the twiddle unit's synthesized view (``twiddle_synth``,
  row 142) took 190 s of CPU time in a trial run, more than the other
  proofs of new rows, because it reads the multiplier.
- The equivalence proofs of the deliberate test bugs start both designs
  from all-zero registers rather than from any equal state, and run only
  at the parameters in their table. Rows 49 and 95 are proved on the
  synthesized view only, so the checks that they weaken are not shown to
  hold.
- The draw takes continuation lines of a multi-line assertion as logic
  (row 95 lies in ``tile_request`` of the write DMA), so such a row can
  only be proved equivalent, never killed.
- The four-step controller has no proof, because the sequencer proofs
  generate resident jobs only. It is checked by its assertions in every
  top-level case.
- The multiplier is proved at 16 bits only, as a chain of proofs joined by
  algebra that no solver checks. The 256-bit multiplier is checked in
  simulation.
- Some register fields are read by no case at values that would show a
  fault: ``PERF_CYCLES`` is compared only at zero, the upper halves of the
  64-bit counters and their wrap are never reached, ``PERF_LANE_OPS`` and
  ``PERF_SCALE_OPS`` are compared with exact counts for pointwise and plain
  forward jobs only, the ring index fields stay below 0x21, and the
  status word's index bits 25 to 31 need jobs of 2^18 points or more,
  which no case with a non-canonical element runs. Reaching them takes
  tens of thousands of jobs or long runs.
- The abort cases accept either ABORTED or the job's own status, as the
  specification allows, so no case requires ABORTED to be written. A
  counter clear in the same cycle as an increment, an ``IRQ_STATUS``
  clear in the same cycle as a set, and a queue error on channel 1 with
  DECERR are not exercised.
- The split of the write DMA into ``bnt_dma_wr`` and ``bnt_dma_wr_read``
  was proved equal to the module before it with ABC at ``LOG_ONCHIP`` 4
  and ``FIELD_W`` 16 only. The splits of ``bnt_seq_fourstep`` (into
  ``bnt_seq_fourstep_batches``) and of ``bnt_twiddle`` (into
  ``bnt_twiddle_schedule``), and the resets added to control registers of
  the sequencer, the command queue, the twiddle unit and the address
  generator, were not proved equal to the earlier RTL. They rest on the
  tests.
- The split of the sequencer into ``bnt_seq`` and ``bnt_seq_resident`` was
  not proved equal to the single module before it. The equivalence check
  of the two gave no answer in one mode and, in the others, a difference
  on registers without reset with an incomplete trace.
- The gate-level runs are simulated without delays, so they check neither
  setup nor hold, and their check for unknown values covers the control
  outputs, not the address and data payloads.
- The simulator runs ``bnt_top`` in two states, so an unknown read from a
  register-file macro model shows as a defined value in the top-level and
  address generator runs. The RAM wrapper's assertion catches such a read,
  and ``make test-macros`` checks the unknown value in four states.
- The unit testbenches are not part of the coverage figures, and the
  coverage list leaves out the cases of the builds with ``LOG_ONCHIP=12``,
  the 2^12-point performance cases and the field-corner cases, which add
  build time and were not measured for coverage. No coverage build defines
  ``BNT_RAM_MACROS``, so the macro branch of the RAM wrapper has no
  coverage figure.
- Toggle coverage is reported for information, with no limit, and was
  measured once, on one build.
- Only a subset of the cases runs under Verilator (``make test-verilator``
  and the coverage list), because a Verilator build of a wide
  configuration takes tens of minutes (section Simulator speed).
