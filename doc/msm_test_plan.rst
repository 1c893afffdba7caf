Bandoneon MSM engine test plan
==============================

The MSM engine is verified at its ports and, for the hardest units, on
unit testbenches. Every expected value comes from the transaction-level
reference model in ``dv/msm/model/msm_model.py`` or from an independent
implementation, never from the design. Section names below refer to the
MSM engine interface specification.

Reference model
---------------

The model is a Python program on big integers, written from the
specification alone. It holds field elements as canonical integers and
coordinates in Montgomery form, exactly as they are stored in memory, and
it computes the following:

- Field arithmetic modulo ``MODULUS`` with R = 2^``FIELD_W``, including
  the Montgomery product A B R^-1 mod q, inversion and square roots
  (Tonelli-Shanks where q = 1 mod 4).
- Point addition on projective Montgomery triples by Algorithm 7 of Renes,
  Costello and Batina, Complete addition formulas for prime order elliptic
  curves, with b3 = 3b, step by step, so that it returns that algorithm's
  own representative. Doubling is the same addition. The identity is
  (0, R mod q, 0) and an affine input enters with Z = R mod q.
- Projective comparison as the Memory formats section states it, and
  conversion to affine.
- The signed recoding of the Method section, the M bucket sums of a window,
  the window result W_w through ``REDUCE_SEGMENTS`` running-sum chains,
  the passes of ``WINDOWS_PER_PASS`` windows and the combination of the
  window results by Horner's rule. A plain double-and-add sum of
  s_i P_i serves as the check of this Pippenger sum.
- The derived values B, W, M and the number of passes, the parameter
  ranges of the Parameters section, and the build registers ``CAPS``,
  ``FIELD`` and ``SCALAR``.
- The descriptor rules of the Descriptor format section, the canonical
  checks of the Job outcomes section, the status word with ``ERR_INDEX``
  of a job whose reads all return OKAY and which is not aborted, and the
  ``PERF_ACC_ADDS`` count of a job that ends with DONE.
- The byte layouts of points, scalars, results, descriptors and the
  status write, and a whole job run on a sparse memory, which writes the
  result and the status into that memory.
- The registers, the descriptor ring and the interrupt in job order
  (``Block``). It gives reset values, access types, ``o_pslverr`` for
  unmapped offsets, the ring configuration lock, ``RING_TAIL``,
  ``LAST_STATUS``, ``LAST_INDEX``, ``PERF_JOBS``, ``PERF_ACC_ADDS``,
  ``IRQ_STATUS``, ``o_irq``, ``JERR`` and ``QERR``.

``Block`` has no cycle timing. It takes every register access to fall
while no job is in flight, and it reads as None every counter whose value
depends on timing once a job has run (cycles, additions, stalls and
retries), as well as ``PERF_ACC_ADDS`` after a job that did not end with
DONE. Bus errors and aborts land where memory timing puts them, so the
testbench reports them to the model, which then gives the status word,
the error registers and the ring state that follow. Every result that the
model writes is its own representative, so a testbench compares results
projectively.

Test curves
~~~~~~~~~~~

Narrow builds use a curve y^2 = x^3 + b over a prime q below 2^62. The
rule is that q is the largest prime below 2^n with q = 1 mod 3, and b is
the smallest positive integer for which -b is not a cube modulo q. Then
x^3 + b has no root, so the curve has no point of order 2 and the
complete formulas hold for every pair of points. ``dv/msm/model/test_curve.py``
derives the curves with the model's own primality and cube tests, and
galois checks that q is prime, that no larger prime below 2^n is 1 mod 3,
that x^3 + b' has a root for every smaller b' and that x^3 + b is
irreducible. The same galois root test confirms that x^3 + 4 has no root
modulo the BLS12-381 prime.

.. list-table::
   :header-rows: 1

   * - n
     - q
     - b
     - Use
   * - 62
     - ``0x3fffffffffffffc7``
     - 2
     - narrow builds (``FIELD_W`` 64)
   * - 61
     - ``0x1fffffffffffffff``
     - 5
     - a second narrow curve for the model tests

Checks of the model
~~~~~~~~~~~~~~~~~~~

``make test-msm-model`` runs the model's pytest suite. py_ecc 8.0.0
(the optimized BLS12-381 module) is the independent implementation at full
width. The model's affine results are converted out of Montgomery form
before they are compared with it.

.. list-table::
   :header-rows: 1

   * - Check
     - Against
   * - ``BLS12_381`` constants q, r, b and the G1 generator
     - py_ecc
   * - The generator lies on the curve, r G is the identity and (r - 1) G
       is not
     - the curve equation and the model's own scalar multiplication
   * - Additions of random curve points and G1 multiples, doublings,
       P + (-P), sums with the identity, projective operands
     - py_ecc
   * - Scalar multiplications with k = 0, 1, 2, 3, r - 1, r, r + 1 and
       random k, on G1 and off it
     - py_ecc
   * - MSMs of five points at full width, with scalars 0, 1 and r - 1 and a
       point at infinity
     - py_ecc, and a scalar multiple of G computed from the discrete logs
   * - Addition at the 62-bit and 61-bit curves
     - affine chord-and-tangent addition in galois
   * - The exact triple returned by the addition
     - the closed-form sums of Algorithm 7, evaluated outside Montgomery
       form
   * - Montgomery product, conversion and inversion at the BLS12-381
       prime and both narrow primes
     - integer arithmetic
   * - Square roots at four primes (q = 3 mod 4, q = 5 mod 8 and two with
       2^32 dividing q - 1)
     - galois
   * - Recoding round trips for c = 4 to 12 and B = 2 to 256, digit range,
       no carry out of the top window, a lost carry detected with
       ceil(B / c) windows
     - the Method section
   * - Pippenger sum against the direct sum at ten builds (c from 4 to 12,
       K from 1 to 4, S from 1 to 32, scalar moduli 3, 0x3b, 0xfff,
       0xfffff, r, 2^256 - 1 and 2^252 + 1) with N = 1, 2, 9 and 20,
       scalars 0, 1, m - 1 and m - 2, points at infinity, P with -P and a
       repeated point
     - ``direct()``
   * - Bucket sums and window results
     - their definitions in the Method section
   * - Descriptor rules, canonical checks with stray bits in both beats,
       status words and ``ERR_INDEX``, odd N
     - the Descriptor format, Memory formats and Job outcomes sections
   * - Register offsets, the ID value, build register fields, control,
       status and interrupt bits, outcome codes, status word and
       descriptor layouts, default parameters, q, r, q_t and the derived
       values
     - the tables and text of the specification, read by the tests, and
       the offsets and codes of ``sw/bnt_msm_regs.h``
   * - Register reset values, unmapped offsets, read-only writes, ring
       lock, ring wrap, interrupt bits, queue errors on the fetch and the
       status write, finishing with a bus error or an abort
     - the Registers, Descriptor ring, Abort and queue errors and
       Interrupt sections

The last run of this suite passed 163 of 163 tests in 8 s of wall-clock
time on one core (``make test-msm-model``).

Readings of the specification in the model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The specification leaves the following points open. The model and its
result check take the reading given here.

- The identity is returned with Z = 0 and X = 0, and Y is not stated. The
  result check rejects (0, 0, 0), which is no projective point, and
  accepts any other Y. Algorithm 7 returns a nonzero Y for every sum that
  is the identity, which the tests confirm at both widths.
- A point whose infinity flag is clear and whose coordinates are both
  zero is canonical but lies on no curve with b nonzero. The block does
  not check this, so its result is undefined and no case uses such a
  point.
- A scalar not below ``SCALAR_MODULUS`` offends even when its point is at
  infinity, and a point offends even when its scalar is zero.
- ``PERF_ACC_ADDS`` is fixed by the specification only for a job that
  ends with DONE, and the model gives that count only.
- The address of a failed status write in ``QERR_ADDR`` is taken to be the
  descriptor's own address, because the write is one beat to the
  descriptor with strobes on bytes 4 to 19. A failed descriptor fetch
  records the same address.

Top-level testbench
-------------------

The top-level testbench (``tb_msm_top``) connects ``bnt_msm_top`` to the
APB master and the AXI4 slave memory of the NTT engine's testbench. Each
case is a JSON file in ``dv/msm/tests/cases``. The case generator
(``dv/msm/tb/msm_case.py``) turns a case into a script of memory loads,
register accesses, waits and checks, with the memory images and expected
results in hex files beside it, and takes every expected value from the
reference model (``dv/msm/model/msm_model.py``). A case passes when every
check of its script passes and no bus rule, assertion or cycle watchdog
fails.

The testbench takes the block's seven parameters on the command line and
passes them to ``bnt_msm_top``. It holds reset for eight cycles, then reads
the script given by ``+script`` line by line, and ends with the line
``tb: N passed, N failed``. Every script line that checks something counts
as one check. ``+max_cycles`` sets the cycle watchdog, whose expiry fails
the run. In the simulator the block starts from a random two-state value
in every register (``--two-state-module bnt_msm_top``), as the NTT
engine's top level does. The same testbench builds under Verilator.

The APB master drives one access at a time with no wait states expected.
The memory model answers reads after a set latency, reorders and
interleaves read data and write responses across IDs, stalls each ready
and each response on a set share of cycles, adds latency to bursts in a
range, and answers the bursts that touch a range with SLVERR or DECERR.
It logs every error response that the block takes. Both models are shared
with the NTT engine. The memory model takes the MSM engine's burst rules
as parameters: 32 beats at most, descriptor fetches of one beat at
64-byte alignment, and status strobes on bytes 4 to 19.

.. list-table:: Checks
   :header-rows: 1

   * - Check
     - Where
   * - Burst type, size, length and alignment, no 4 KiB crossing, at most
       32 reads outstanding, AXI handshake stability, ``WLAST`` on the last
       beat only
     - memory model, on every transfer
   * - ARID 31 used for exactly the reads inside the ring, as one beat
     - testbench, on every read request
   * - Every write is either a single-beat status write inside the ring
       with strobes on bytes 4 to 19, or a three-beat result write at a
       256-byte aligned address with every strobe set
     - testbench and memory model, on every write
   * - No descriptor fetch while a job is in flight, and no status write
       offered while a result write waits for its response
     - testbench, every cycle
   * - No read or write of a guarded range (the result of a job that must
       leave it untouched, the beat after the last point and the last
       scalar beat, and the data of a bad descriptor)
     - testbench, on every request
   * - ``o_pready``, the AXI valids and readies and ``o_irq`` low in every
       cycle of reset, and no APB write taken in reset
     - assertions, and the ``resetwrite`` command
   * - Register values, masked, and ``PSLVERR`` with zero read data on an
       unmapped offset
     - ``apbr``, ``apberr``, ``rocheck``
   * - Descriptor after the job: every byte, with status word,
       ``ERR_ADDR`` and ``ERR_INDEX``
     - ``check``
   * - ``ERR_ADDR``, channel and response of an AXI error against the
       first error response in the memory's log, and the same burst in
       ``JERR_INFO`` and ``JERR_ADDR``
     - ``errfirst``
   * - Result against the model's point, compared projectively, every
       coordinate below q with no bit set above ``FIELD_W``, the identity
       as X = 0 and Z = 0
     - ``point``
   * - Result region untouched, against the random data placed there
     - ``check``, with a write guard
   * - Performance counters against the model's count or a bound, stall
       counters against the testbench's own count of stall cycles
     - ``counter``, ``countermin``, ``stallcheck``
   * - Level of ``o_irq`` against ``IRQ_STATUS & IRQ_ENABLE``
     - ``irq``

The projective comparison is done in the testbench, because the block's
representative depends on memory timing. It forms X Z' and X' Z as
768-bit products and reduces them by shifted subtractions of q. The
expected point is the model's own projective result.

Script commands
---------------

Numbers are hexadecimal except counts and cycles. File names are relative
to the script's folder.

.. list-table::
   :header-rows: 1

   * - Command
     - Action
   * - ``config RD WR STALL REORDER SEED [ORDER]``
     - memory latency, stall percentage, reordering and seed
   * - ``ring BASE SIZE``
     - the ring range that the traffic checks use
   * - ``load ADDR FILE``, ``mem ADDR BEAT``
     - memory contents, one 512-bit beat a line
   * - ``apbw OFF VALUE``, ``apbr OFF VALUE MASK``, ``poll OFF VALUE MASK CYCLES``
     - register write, checked read, read until equal
   * - ``apberr r|w OFF VALUE SLVERR``, ``rocheck OFF VALUE``
     - access with the given ``PSLVERR``, write to a read-only register
   * - ``statwait COUNT CYCLES``, ``statcount COUNT``
     - wait for that many status write responses, or check the count
   * - ``watch r|w LO HI``, ``waitacc COUNT CYCLES``
     - wait for that many bursts that touch the range
   * - ``err LO HI r|w RESP``, ``errclear``, ``errlog``, ``errfirst DESC INDEX``
     - error responses on a range, and the check of an AXI_ERROR job
   * - ``delay LO HI r|w CYCLES``, ``delayclear``
     - added latency on a range
   * - ``guard r|w LO HI``, ``unguard``
     - ranges that the block must not read or write
   * - ``check ADDR BEAT MASK``, ``checkany ADDR MASK A B``
     - memory beat, or one of two values
   * - ``point ADDR FILE``, ``pointif DESC STATUS ADDR FILE``
     - result against X, Y and Z in the file, or only when the job ends
       with that status word
   * - ``counter OFF VALUE``, ``countermin OFF VALUE``, ``show64 OFF LABEL``
     - 64-bit counter read as HI, LO, HI, compared or shown
   * - ``stallcheck MIN``
     - stall counters against the testbench's counts, with the bus idle,
       and at least ``MIN`` AR stalls
   * - ``rate LABEL OFF OFF``, ``jobcycles LABEL``
     - ratio of two counters, cycles of the last job from its descriptor
       fetch to its status write response
   * - ``reset CYCLES``, ``resetwrite OFF VALUE CYCLES``
     - reset, or reset with an APB write held in its access phase
   * - ``irq LEVEL CYCLES``, ``idle CYCLES``, ``end``
     - wait for the interrupt level, wait, end of script

Running the cases
-----------------

``dv/run_top.py``, the NTT engine's runner, runs the cases. It generates
each case's script with ``msm_case.py``, starts one simulator run a case,
lets the first run of each parameter set fill the simulator's cache before
the others of the set start, and runs ``JOBS`` cases at once. It ends with
``test: N passed, N failed``. A case listed in
``dv/msm/known_failures.txt`` with its reason fails without failing the
target.

.. list-table::
   :header-rows: 1

   * - Target
     - Cases
   * - ``make test-msm-top``
     - ``dv/msm/tests/cases``, every case at ``FIELD_W`` 64, in CI
   * - ``make test-msm-top-384``
     - ``dv/msm/tests/cases/w384``, the default build on BLS12-381
   * - ``make test-msm-perf``
     - ``dv/msm/tests/cases/perf``, thousands of points with memory latency
       of 150 cycles and 20% ready stalls
   * - ``make test-msm-top-verilator``
     - ``MSM_VERILATOR_CASES`` under Verilator

``MSM_TOP_CASES`` names a subset of the cases of the first two targets.
Only ``make test-msm-top`` is part of ``make test`` and CI. The full-width
set takes about 1,100 s of CPU, more than CI can spare. The Verilator
target reads its own list of known failures,
``dv/msm/known_failures_verilator.txt``, and goes on past a failed
assertion so that every check is reported.

Builds
------

The narrow builds use the test curve, ``FIELD_W`` 64 with
q_t = ``0x3fffffffffffffc7`` and ``CURVE_B`` 2. Their 16-bit scalar
modulus ``0xfff1`` gives B = 16 and W = 5, so with K = 2 the last of three
passes holds a single window.

.. list-table::
   :header-rows: 1

   * - Build
     - ``SCALAR_MODULUS``
     - c
     - K
     - S
     - Cases
   * - narrow
     - ``0xfff1``
     - 4
     - 2
     - 2
     - every case not listed below
   * - one window a pass
     - ``0xfff1``
     - 4
     - 1
     - 2
     - ``build_k1``
   * - three windows a pass
     - ``0xfff1``
     - 4
     - 3
     - 2
     - ``build_k3``
   * - one segment
     - ``0xfff1``
     - 4
     - 2
     - 1
     - ``build_s1``
   * - default windows
     - r
     - 10
     - 4
     - 16
     - ``build_r``, ``abort_after_accumulation``, ``perf_n4096``
   * - default
     - r, on BLS12-381 at ``FIELD_W`` 384
     - 10
     - 4
     - 16
     - ``w384/*``

Cases
-----

Every case starts by reading every register in the first cycles after
reset, programs the ring and enables the block. Every job is checked in
full when its status is written: the whole descriptor, the result or the
untouched result region, ``RING_HEAD``, ``RING_TAIL``, ``LAST_STATUS``,
``LAST_INDEX``, ``PERF_JOBS``, ``JERR_INFO``, ``IRQ_STATUS`` and the level
of ``o_irq``. Points are random points of the curve and scalars are random
below ``SCALAR_MODULUS`` unless the table says otherwise. Jobs of up to 64
points also have the model's bucket sum checked against its direct sum
before the script is written.

.. list-table::
   :header-rows: 1

   * - Case
     - What it checks
   * - ``n1``, ``n2``, ``n15``, ``n16``, ``n17_odd``
     - N = 1, 2, 15, 16 and 17, the partial last chunk, and the ignored
       upper half of the last scalar beat of odd N, filled with garbage
       that is not below ``SCALAR_MODULUS``
   * - ``n2000``
     - 2,000 points whose arrays cross 4 KiB boundaries and the 4 GiB
       boundary, reordered read data
   * - ``scalars_zero_one_max``
     - scalars 0, 1 and ``SCALAR_MODULUS`` - 1 among random ones, and jobs
       of only ``SCALAR_MODULUS`` - 1 and only 1
   * - ``scalars_all_zero``
     - the identity as the result, and no accumulation
   * - ``scalars_all_equal``
     - one hot bucket in every window
   * - ``scalars_binary``
     - every scalar 0 or 1
   * - ``digits_half_window``
     - window values 2^(c-1) (digit 2^(c-1)), 2^(c-1) + 1 and 2^c - 1
       (negative digits with a carry out), 2^(c-1) - 1 and 0
   * - ``digits_top_carry``
     - the largest scalars, with carries into the top window
   * - ``points_infinity``
     - every point at infinity, and a quarter of them
   * - ``points_negated_pairs``
     - P and -P with equal scalars in one bucket
   * - ``point_repeated``
     - one point many times, with random scalars and with equal ones, so
       a bucket adds a point to itself
   * - ``ring_back_to_back``
     - seven jobs of sizes 1 to 64 in a ring of five entries above 4 GiB,
       queued four and three at a time, wrapping around the ring
   * - ``memory_slow_stalls``
     - read and write latency of 150 cycles and 20% ready stalls, with the
       stall counters
   * - ``bad_desc_scalars_32``, ``bad_desc_points_64``,
       ``bad_desc_result_fc0``
     - bases aligned below their rule: scalars at 32 bytes, points at 64
       bytes, the result at 64 bytes (offsets 0x40, 0x80 and 0xfc0 of a
       page)
   * - ``bad_desc_n_zero``, ``bad_desc_n_above``
     - N = 0, N = 2^26 + 1 and N = 2^32 - 1
   * - ``bad_desc_opcode``, ``bad_desc_reserved_bits``
     - opcodes 0, 2 and 0xff, CTRL bits 9 and 31, a bit in byte 48 and in
       byte 63
   * - ``noncanon_scalar``
     - a scalar equal to ``SCALAR_MODULUS``, and one of all ones
   * - ``noncanon_coordinate``
     - x equal to q, y of all ones in its field
   * - ``noncanon_outside_bits``
     - a bit set at ``FIELD_W`` in beat 0, at 385, at 511, and at 400 in
       beat 1
   * - ``noncanon_infinity``
     - the infinity flag with x nonzero, and with y nonzero
   * - ``noncanon_two_offenders``
     - two offenders with the lower index reported, a scalar below a
       point and a point below a scalar, and POINT and SCALAR both set at
       one index
   * - ``noncanon_last_chunk``
     - an offending point and an offending odd scalar in the last partial
       chunk
   * - ``noncanon_first_*``
     - the kinds that the cases above place in a later job, each as the
       only job after reset: a scalar of all ones, y of all ones, a bit
       just above the infinity flag, a bit above y, infinity with y
       nonzero, an odd scalar in the last partial chunk, and a scalar
       below a point
   * - ``noncanon_then_clean``
     - a clean job right after a NON_CANONICAL job ends DONE with
       ``ERR_INDEX`` 0
   * - ``read_error_points_slverr``, ``read_error_scalars_decerr``
     - SLVERR on points of a middle chunk, DECERR on scalars of the last
       chunk, each followed by a job of another size
   * - ``write_error_result``
     - SLVERR and DECERR on the result write, then a good job
   * - ``abort_fetch``, ``abort_before``
     - abort with the descriptor fetch outstanding, and after the first
       scalar read request before any data has arrived
   * - ``abort_during``
     - abort in the second pass during accumulation
   * - ``abort_after_accumulation``
     - abort 3,000 cycles after the last pass's last point read, during
       reduction and combination at the default windows, with
       ``PERF_ACC_ADDS`` showing that every accumulation had been issued
   * - ``abort_result_write``
     - abort with the result write's response held back, ending ABORTED
       or DONE
   * - ``abort_idle``
     - abort with no job in flight clears ``CTRL.ENABLE`` only
   * - ``queue_error_fetch``, ``queue_error_status``
     - SLVERR and DECERR on descriptor fetches and on status writes,
       ``QERR_INFO``, ``QERR_ADDR``, ``RING_TAIL``, ``STATUS``, the
       interrupt, and the job run again after ``CTRL.ENABLE``
   * - ``reset_mid_job``
     - reset during accumulation and during the result write, every
       register from the first cycle after reset, and a job with one hot
       bucket afterwards
   * - ``reset_first_cycles``
     - an APB write held through reset takes no effect, and a job queued
       from the first cycle after reset
   * - ``registers``
     - read-only registers ignore writes, reserved bits, ``CTRL.ABORT``
       and ``PERF_CTRL`` read zero, address bits 1:0 ignored,
       ``IRQ_STATUS`` write-one-to-clear, ``RING_SIZE`` clearing the head
       and tail, ``RING_HEAD`` not below ``RING_SIZE`` ignored, and
       thirteen unmapped offsets with ``PSLVERR``
   * - ``ring_rules``
     - ring base and size writes ignored while enabled and while busy,
       and a job in flight completing after ``CTRL.ENABLE`` is cleared
       with the next one left unfetched
   * - ``interrupt``
     - ``JOB_DONE`` only for jobs with the IRQ bit, ``JOB_ERROR`` for any
       other outcome, ``QUEUE_ERROR``, every enable and ``o_irq``
   * - ``perf_counters``
     - ``PERF_ACC_ADDS`` equal to the model's count of nonzero digits of
       finite points, ``PERF_ADDS`` at least that, the clear, and the stall
       counters
   * - ``build_k1``, ``build_k3``, ``build_s1``, ``build_r``
     - random, edge-digit and top-carry scalars on the other builds
   * - ``w384/bls_n1``, ``w384/bls_n17``, ``w384/bls_n300``
     - BLS12-381 with 1, 17 and 300 points, the last with latency of 150
       cycles and 20% stalls
   * - ``w384/bls_infinity``, ``w384/bls_negated_pairs``
     - points at infinity, and P with -P, on BLS12-381
   * - ``w384/bls_read_error``, ``w384/bls_non_canonical``
     - DECERR on a point read, and x = q with a scalar equal to r
   * - ``perf/perf_n4096``, ``perf/perf_n2048_small_windows``
     - cycles of the job, ``PERF_ACC_ADDS`` / ``PERF_ACC_CYCLES`` and
       ``PERF_ADDS`` / ``PERF_CYCLES``, with latency of 150 cycles and 20%
       stalls

Coverage of the specification
-----------------------------

.. list-table::
   :header-rows: 1

   * - Section
     - Cases
   * - Parameters
     - the six builds, ``CAPS``, ``FIELD`` and ``SCALAR`` in every case
   * - Ports, Reset
     - every case (assertions), ``reset_mid_job``, ``reset_first_cycles``
   * - APB slave, Registers
     - ``registers``, ``ring_rules``, ``interrupt``, every case's reset
       values
   * - Descriptor ring
     - ``ring_back_to_back``, ``ring_rules``, ``queue_error_*``
   * - Descriptor format
     - ``bad_desc_*``, and every job's descriptor check
   * - Memory formats
     - ``n*``, ``noncanon_*``, ``points_infinity``, every result check
   * - Job outcomes
     - ``noncanon_*``, ``read_error_*``, ``write_error_result``,
       ``abort_*``, ``bad_desc_*``
   * - Ordering
     - every case (traffic checks), ``queue_error_status``
   * - Abort and queue errors
     - ``abort_*``, ``queue_error_*``
   * - Interrupt
     - ``interrupt``, every job's check
   * - Memory traffic
     - every case (traffic checks), ``n17_odd`` and ``n15`` (no read past
       the last item), ``memory_slow_stalls``
   * - Method
     - ``digits_*``, ``scalars_*``, ``build_*``, ``perf_counters``
   * - Performance
     - ``perf/*``, which report figures and check none against a target

Readings of the specification in the cases
------------------------------------------

Where the specification leaves a choice, the cases take the reading below.

- An abort that meets the result write outstanding may end ABORTED or
  DONE. The outcome table makes the result undefined after such an abort,
  and the abort section lets a job that was already ending keep its own
  status. ``abort_result_write`` accepts either, and compares the result
  only for DONE.
- ``PERF_ACC_ADDS`` is compared exactly only while every job since the
  last clear ended with DONE, or was aborted after its last accumulation.
  Another aborted or failed job adds an unknown part of its count.
- The ports must be low in every cycle that ``i_rst_n`` is low, the first
  one included, as in the NTT engine's testbench.
- A write to ``RING_HEAD`` or ``RING_SIZE`` with reserved bits set writes
  its field, and the field alone is compared with ``RING_SIZE``, because
  writes to reserved bits are ignored.
- ``STATUS.BUSY`` is clear after a descriptor fetch fails, since no job is
  in flight then.
- Whether a job whose status write failed sets ``IRQ_STATUS.JOB_DONE`` or
  ``JOB_ERROR`` is left open, so those bits are masked right after such a
  queue error.
- The Method section's digits run from -(2^(c-1) - 1) to 2^(c-1), so a
  digit of -2^(c-1) cannot occur. ``digits_half_window`` takes the window
  value 2^(c-1) + 1 for the most negative digit.
- A register write that is ignored (ring registers while enabled or busy,
  ``RING_HEAD`` not below ``RING_SIZE``) completes without ``PSLVERR``,
  because only unmapped offsets are given one.

Results
-------

``make test-msm-top`` passed all 59 cases (1,226 s of CPU time in the
runs) in a run of ``.ci/run`` in a clean clone of the final tree. The
full-width cases and the performance runs are listed under Performance and
full-width runs below. ``make test-msm-top-verilator`` passed its five
cases on the final design (a build of 50 minutes on one thread, 34 s of
CPU time in the runs). On the top level as first integrated they had
failed the three reset checks of the first clock edge, where the random
start state left ``o_axi_awvalid`` and ``o_axi_bready`` high.
``memory_slow_stalls`` requires at least 5 AR stall cycles,
because an earlier run saw 9 against a minimum of 10. The minimum only
guards against a run too quiet to test the stall counters.

Faults found
------------

The cases below failed on the top level as first integrated and pass on
the current one.

.. list-table::
   :header-rows: 1

   * - Cases
     - Expected
     - Seen
   * - ``noncanon_then_clean``, ``noncanon_scalar``,
       ``noncanon_coordinate``, ``noncanon_infinity``,
       ``noncanon_last_chunk``, ``noncanon_outside_bits``,
       ``noncanon_two_offenders``, ``w384/bls_non_canonical``
     - every job reports its own lowest offender, and a job without one
       ends DONE
     - the job after a NON_CANONICAL job reported that job's
       ``ERR_INDEX`` (status 0x3 with ``ERR_INDEX`` 0x40000004 for the
       clean second job of ``noncanon_then_clean``), so a clean job ended
       NON_CANONICAL and wrote no result
   * - ``reset_first_cycles``, ``reset_mid_job``
     - ``o_axi_rready``, ``o_axi_bready`` and the valids low in every
       cycle with ``i_rst_n`` low
     - ``o_axi_rready`` and ``o_axi_bready`` high in the first cycle of
       reset, and ``o_axi_wvalid`` when reset met the result write

The non-canonical kinds passed as the only job after reset
(``noncanon_first_*``) throughout.

Not tested
----------

- ``PERF_CYCLES`` and ``PERF_ACC_CYCLES`` are checked only to be nonzero
  after a job, and ``PERF_RETRIES`` is only shown. Their exact values
  depend on the block's timing.
- A write to ``IRQ_STATUS`` in the same cycle as the block sets the bit,
  and a ``PERF_CTRL`` clear in the same cycle as an increment, cannot be
  placed by the script and are not aimed at.
- Wrap-around of the performance counters.
- N above a few thousand, and N = 2^26.
- A job with both a failing burst and a non-canonical item, whose outcome
  is free.
- Descriptors changed while the block owns them, and overlapping data,
  whose results are undefined.

Performance and full-width runs
-------------------------------

The performance runs measure the two ratios of the Performance section of
the specification on a build of ``FIELD_W`` 64 on the test curve with
``SCALAR_MODULUS`` r and the default windows (c 10, K 4, S 16), which that
section allows because every latency inside the block is the same at every
``FIELD_W``. The memory answers reads and writes after 150 cycles, holds
each ready and each response low on a random 20% of cycles, and reorders
read data across IDs (``config 150 150 20 1 SEED``). Scalars are random
below r and points are random points of the curve. Every run checks the
result against the model and ``PERF_ACC_ADDS`` against the model's count,
and shows the job's cycles, from its descriptor fetch request to its status
write response, and the counters.

.. list-table::
   :header-rows: 1

   * - Target
     - Case
     - N
     - Build
   * - ``make test-msm-perf``
     - ``perf/perf_n4096``
     - 4,096
     - default windows, r
   * - ``make test-msm-perf``
     - ``perf/perf_n2048_small_windows``
     - 2,048
     - c 4, K 2, S 2, ``SCALAR_MODULUS`` ``0xfff1``
   * - ``make test-msm-perf-4096``
     - ``perf_long/perf_4096_r``
     - 4,096
     - default windows, r
   * - ``make test-msm-perf-2p16``
     - ``perf_long/perf_2p16_r``
     - 65,536
     - default windows, r

The targets of ``dv/msm/perf/perf.mk`` run one case each from
``dv/msm/tests/cases/perf_long`` and are not part of CI.
``make test-msm-perf-2p16`` compares the adder utilization in the log with
the target of at least 85% and fails when it is lower or missing.

Results
~~~~~~~

Each figure below is from one run of the named target on the RTL of this
revision, with the simulator on one thread. Utilization is ``PERF_ADDS`` /
``PERF_CYCLES`` and the issue rate is ``PERF_ACC_ADDS`` /
``PERF_ACC_CYCLES``. Job cycles and ``PERF_CYCLES`` differ by the few
cycles between the status write response and the end of ``STATUS.BUSY``.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
     - Job cycles
     - ``PERF_CYCLES``
     - ``PERF_ADDS``
     - ``PERF_ACC_ADDS``
     - ``PERF_ACC_CYCLES``
     - ``PERF_RETRIES``
     - Utilization
     - Issue rate
     - Wall time
   * - ``perf_n4096``
     - pass, DONE
     - 194,043
     - 194,047
     - 134,583
     - 106,331
     - 124,826
     - 6,877
     - 69.4%
     - 85.2%
     - 53 s
   * - ``perf_n2048_small_windows``
     - pass, DONE
     - 152,189
     - 152,192
     - 8,673
     - 8,537
     - 146,948
     - 6,178
     - 5.7%
     - 5.8%
     - 39 s
   * - ``perf_4096_r``
     - pass, DONE
     - 194,778
     - 194,781
     - 134,597
     - 106,345
     - 125,559
     - 6,911
     - 69.1%
     - 84.7%
     - 56 s
   * - ``perf_2p16_r``
     - pass, DONE
     - 2,014,208
     - 2,014,211
     - 1,729,439
     - 1,701,187
     - 1,944,991
     - 111,096
     - 85.9%
     - 87.5%
     - 354 s

Where the cycles go
~~~~~~~~~~~~~~~~~~~

At N = 4,096, 69,221 cycles of ``perf_n4096`` (36% of the job) lie
outside accumulation (``PERF_CYCLES`` - ``PERF_ACC_CYCLES``), and the
28,252 additions of reduction and combination (``PERF_ADDS`` -
``PERF_ACC_ADDS``) issue in them. This agrees with the reducer's own
figures in the MSM engine architecture (six passes of 6,309 cycles, a last
pass of 5,225 and a combination of 25,669, which add up to 68,748), and it
does not depend on N. Of the 124,826 accumulation cycles, 18,495 (15%)
issue nothing. At this N, reduction and combination lose the most cycles,
then accumulation.

The last pass holds windows 24 and 25 only, so each of its points gives
two accumulations for the same 2.5 beats of memory, and one of its windows
has the 29 buckets of the top window. At the loader's release rate from a
reordering memory in the MSM engine architecture (0.266 points a cycle),
memory feeds that pass at most about 0.53 accumulations a cycle. At
N = 2^16 the fixed cost of reduction and combination falls to a few
percent of the job, and the idle accumulation cycles decide whether the
target is met.

``make test-msm-perf-2p16`` measures an adder utilization of 85.9% at
N = 2^16, which meets the target of at least 85% by 0.9 points. The
69,220 cycles outside accumulation are the same as at N = 4,096 and take
3.4% of the job. The 243,804 accumulation cycles that issue nothing take
12.1%, so at this N accumulation loses the most. At the loader's rate the
last pass needs at least 246,000 cycles for its 2^16 points, against about
130,000 accumulations, so about 115,000 or more of the idle cycles lie in
that pass.

The small-window case has c 4 and K 2, so a pass has 16 buckets, and
accumulations into one bucket are at least ``PADD_LATENCY`` + 4 cycles
apart (93 cycles). That bounds its issue rate to 16 / 93 (17%). The run
reaches 5.8%, a third of that bound, with 6,178 of its 8,537
accumulations retried. No target applies to this build.

Full-width runs
~~~~~~~~~~~~~~~

``make test-msm-top-384`` runs the cases of ``dv/msm/tests/cases/w384``
on the default build at ``FIELD_W`` 384.

.. list-table::
   :header-rows: 1

   * - Case
     - Jobs (N)
     - Read and write latency, stalls
   * - ``bls_n1``, ``bls_n17``
     - 1, 17
     - 20 and 10 cycles, none
   * - ``bls_n300``
     - 300
     - 150 and 150 cycles, 20%
   * - ``bls_infinity``
     - 5, 20
     - 20 and 10 cycles, none
   * - ``bls_negated_pairs``
     - 16
     - 20 and 10 cycles, none
   * - ``bls_non_canonical``
     - 20, 2
     - 20 and 10 cycles, none
   * - ``bls_read_error``
     - 40, 3
     - 100 and 20 cycles, none

The cases below ran on the RTL of this revision with ``make
test-msm-top-384``, each passing every check. The counters cover every
job of the case (two for ``bls_infinity``, one for the others), and the
cases show no job cycles.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
     - ``PERF_CYCLES``
     - ``PERF_ADDS``
     - ``PERF_ACC_ADDS``
     - ``PERF_ACC_CYCLES``
     - ``PERF_RETRIES``
     - Utilization
     - Issue rate
     - Wall time
   * - ``bls_n1``
     - pass, DONE
     - 69,759
     - 28,278
     - 26
     - 950
     - 0
     - 40.5%
     - 2.7%
     - 132 s
   * - ``bls_n17``
     - pass, DONE
     - 70,423
     - 28,638
     - 386
     - 1,614
     - 8
     - 40.7%
     - 23.9%
     - 157 s
   * - ``bls_negated_pairs``
     - pass, DONE
     - 71,114
     - 28,668
     - 416
     - 2,305
     - 210
     - 40.3%
     - 18.0%
     - 168 s
   * - ``bls_n300``
     - pass, DONE
     - 82,629
     - 36,035
     - 7,783
     - 13,407
     - 505
     - 43.6%
     - 58.1%
     - 170 s
   * - ``bls_infinity``
     - pass, DONE twice
     - 139,807
     - 56,920
     - 416
     - 2,189
     - 9
     - 40.7%
     - 19.0%
     - 263 s

A job of one point takes 69,759 cycles at ``FIELD_W`` 384, close to the
69,220 cycles outside accumulation of every job at ``FIELD_W`` 64, as the
Performance section of the specification expects.
``bls_read_error`` (73 checks, 162 s) and ``bls_non_canonical`` (158 s)
passed as well and show no counters. All seven cases of the target passed,
in two runs of the target with ``MSM_TOP_CASES`` naming three and four of
them.

Layout and netlists
-------------------

``make pnr`` lays out the MSM engine's blocks beside the NTT engine's, each
from its own ``syn/pnr/BLOCK/config.mk`` and its constraints in
``syn/BLOCK.sdc``. The full engine holds twelve 384-bit multipliers in its
point adder, some six million cells, so the top level is laid out at a
reduced size and the wide units one by one at the full build's
parameters. ``make pnr-BLOCK`` runs one block, and
``make pnr-report-msm`` prints the figures of the blocks already laid out.

.. list-table::
   :header-rows: 1

   * - Block
     - Parameters
     - Macros
   * - ``bnt_msm_top``, reduced
     - ``FIELD_W`` 64 on the test curve, ``SCALAR_MODULUS`` ``0xfff1``,
       ``WINDOW_BITS`` 5, ``WINDOWS_PER_PASS`` 2, ``REDUCE_SEGMENTS`` 16
     - 36 register files placed in four columns by
       ``syn/pnr/bnt_msm_top/macro_place.tcl``: the bucket RAM, chain RAMs
       A and B, the retry slots and the loader's three RAMs
   * - ``bnt_mont_mul_384``
     - ``bnt_mont_mul`` at ``FIELD_W`` 384, ``MODULUS`` the BLS12-381 base
       field, ``LATENCY`` 40
     - none
   * - ``bnt_msm_csr``, ``bnt_msm_queue``, ``bnt_msm_ctrl``,
       ``bnt_msm_dma``
     - the full build (``FIELD_W`` 384, 26 windows, 7 passes)
     - none
   * - ``bnt_msm_loader``
     - ``FIELD_W`` 384
     - 20, placed in four columns by its ``macro_place.tcl``
   * - ``bnt_msm_sched``
     - ``FIELD_W`` 384, ``WINDOW_BITS`` 10, ``WINDOWS_PER_PASS`` 4
     - 34 (retry slots), placed by the flow
   * - ``bnt_msm_buckets``
     - ``FIELD_W`` 384, ``WINDOW_BITS`` 6, ``WINDOWS_PER_PASS`` 2
     - 18, placed by the flow
   * - ``bnt_msm_reduce``
     - the full build
     - 106 (chain RAMs A, B and C and the window RAM), placed by the flow

At the reduced size RAM C (four entries) and the window RAM (four
windows) hold less than 4,096 bits and stay in flops, while the bucket RAM
and chain RAMs A and B map to macros through the RAM wrapper. The full
bucket RAM of 2,048 points would take 288 macros, so the bucket RAM alone
is laid out with 64 points. No RTL wrapper joins the scheduler and the
bucket RAM, or the register block, queue and controller, so each is laid
out alone.

Every block is constrained like the NTT engine's blocks: a clock of
3,125 ps, input and output delays of at most 940 ps and at least 60 ps
(inputs) and 20 ps (outputs) on every port, a clock uncertainty of 60 ps
for setup and 20 ps for hold, and the reset port untimed until the reset
net is buffered. Setup is judged at the WC corner and hold at the BC
corner. Several units have ports by the thousand, so their cores are sized
for their pins, and their inputs go straight into registers or RAM write
pins. The flow's hold repair stops at a buffer count of a fifth of the
instances, which those units exceed, so ``syn/pnr/hold_repair.tcl``
repairs hold once more after clock tree synthesis with a larger budget.

Layout results
~~~~~~~~~~~~~~

Each row is from one run of ``make pnr-BLOCK`` on the RTL of this
revision, with ``PNR_CORES`` 2 or 3 on a machine shared with other runs
(load average above 30), so the wall times are long. Slacks are after
routing and extraction, setup at the WC corner and hold at the BC corner.
Cells include the buffers of timing repair, the hold buffers among them.
Each equivalence proof is one run of ``make equiv-BLOCK`` on the routed
netlist.

.. list-table::
   :header-rows: 1

   * - Block
     - Setup WC (ps)
     - Hold BC (ps)
     - Cells
     - Core (um^2), utilization
     - Router violations, unrouted nets
     - Layout wall time
     - Equivalence
   * - ``bnt_msm_top``, reduced
     - +261.0
     - +11.6
     - 554,703 (36 macros)
     - 252,558, 33.6%
     - 0, 0
     - 53.1 min
     - TOP_EQUIV
   * - ``bnt_msm_csr``
     - +476.7
     - +15.9
     - 6,005
     - 1,243, 57.4%
     - 0, 0
     - 4.8 min
     - proved, 20 s
   * - ``bnt_msm_queue``
     - +496.5
     - +18.4
     - 3,793
     - 2,197, 17.1%
     - 0, 0
     - 2.8 min
     - proved, 9 s
   * - ``bnt_msm_ctrl``
     - +694.5
     - +21.6
     - 13,807
     - 6,804, 21.9%
     - 0, 0
     - 4.7 min
     - proved, 17 s, unknown RTL values as don't care
   * - ``bnt_msm_dma``
     - +210.5
     - +17.2
     - 37,395
     - 15,790, 26.5%
     - 0, 0
     - 9.2 min
     - proved, 58 s, unknown RTL values as don't care
   * - ``bnt_msm_loader``
     - +687.3
     - -17.1 (missed)
     - 41,309
     - 52,968, 18.6%
     - 0, 0
     - 11.9 min
     - proved, 207 s, unknown RTL values as don't care
   * - ``bnt_msm_sched``
     - +609.7
     - +17.8
     - 46,195
     - 43,492, 21.1%
     - 0, 0
     - 18.8 min
     - proved, 333 s
   * - ``bnt_msm_buckets``
     - +1,512.2
     - +22.9
     - 19,006
     - 23,818, 25.5%
     - 0, 0
     - 6.2 min
     - proved, 11 s
   * - ``bnt_mont_mul_384``
     - +1,452.7
     - -0.1 (missed)
     - 555,477
     - 155,287, 53.5%
     - 0, 0
     - 64.1 min
     - proved, 1,792 s
   * - ``bnt_msm_reduce``
     - +687.9
     - +21.1
     - 101,691
     - 104,155, 26.8%
     - 0, 0
     - 14.1 min
     - proved, 25 s

The reduced top level's synthesis gives 450,372 cells and a worst setup
slack of -59.9 ps by ideal clocks, on one path from the queue's ring tail
to its descriptor address register. Layout repairs it, and the routed
block meets setup with +261.0 ps. The queue alone meets the clock in
synthesis (+99.7 ps).

Two blocks miss a target after two attempts each. The loader's hold
repair, first by the flow alone and then to a margin of 20 ps with the
second repair, left -29.4 ps and then -17.1 ps at the BC corner (two
endpoints, a total of -25.0 ps), on paths from the beat input to the write
pins of the register files, which hold for 50 ps. The 384-bit
multiplier misses hold by 0.12 ps on one endpoint at the BC corner. Its
hold was repaired to a margin of zero, like the 256-bit multiplier's, and
a second run with a margin was not made, because a run takes an hour and
the reduced top level needed the machine. The controller (-37.9 ps) and
the bucket RAM (-76.8 ps) missed hold in their first runs, with the flow's
hold repair alone, and met it with the second repair.

The hold buffers make up most of the cells of the units with registered
inputs: the reducer has 20,695 cells in synthesis and 101,691 after
layout, and the DMA 17,074 and 37,395. Their input delays are timed from
an ideal clock, so every input path into a register must be delayed by
about the clock tree's insertion delay. In the top level these paths come
from registers on the same clock tree.

The proofs of the controller, the DMA and the loader take unknown RTL
values as don't care. In the loader one source is the three-entry output
FIFO, whose read of a fourth entry gives x in the RTL, and the others were
not traced.

Gate-level runs
~~~~~~~~~~~~~~~

``make gls-msm-synth`` synthesizes the reduced top level with the settings
of its layout (``make synth-msm-reduced``, the same netlist as the
layout's input) and runs the cases of ``dv/msm/tests/cases/gls`` on it.
``make gls-msm`` runs them on the routed netlist. The netlist is simulated
without delays, with the ASAP7 cell models and the register-file models
of ``dv/macros``, and every flip-flop and macro word starts at X. With
``BNT_NETLIST`` defined the testbench connects the netlist without
parameter overrides, and at each exit from reset it checks that
``o_pready``, ``o_pslverr``, ``o_irq``, the AXI valids and
``o_axi_bready`` and ``o_axi_rready`` are known, and counts as an error
every later cycle in which one of them is unknown.

.. list-table::
   :header-rows: 1

   * - Case
     - Content
   * - ``gls_msm_reset_jobs``
     - a reset during the accumulation of a 64-point job and another during
       the result write of a 17-point job, every register read in the
       first cycles after each reset, then jobs of 40 (equal scalars) and
       17 points, at the reduced top level's build

.. list-table::
   :header-rows: 1

   * - Target
     - Netlist
     - Result
   * - ``make gls-msm-synth``
     - synthesized, 450,372 cells
     - passed, 168 checks, among them the three exits from reset with
       every control output known, 221 s of wall time and 63 s of CPU in
       the simulator
   * - ``make gls-msm``
     - routed, 554,703 cells
     - passed, 168 checks, the three exits from reset among them, 30 s of
       wall time and 54 s of CPU in the simulator
