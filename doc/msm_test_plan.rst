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
   * - No descriptor fetch first on AR later than the cycle after the APB
       access that clears ``CTRL.ENABLE`` or writes ``CTRL.ABORT``, or
       after reset, until ``CTRL.ENABLE`` is set again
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
   * - Number of read bursts that touch a range since the last head
       write, which counts the passes that read an item and the bursts
       of a chunk split at 4 KiB
     - ``arcount``
   * - Most data read bursts and most distinct read IDs outstanding at
       once, from each AR handshake to the RLAST beat of its burst
     - ``readpeak``
   * - Whether ``PERF_ACC_CYCLES`` still counts at a given moment, which
       tells at the ports whether a pass is accumulating or draining, or
       has drained
     - ``moving``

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
   * - ``err LO HI r|w RESP [SKIP]``, ``errclear``, ``errlog``,
       ``errfirst DESC INDEX``
     - error responses on a range after the first ``SKIP`` bursts that
       touch it, and the check of an AXI_ERROR job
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
   * - ``arclear``, ``arcount LO HI MIN MAX``
     - clear the log of read bursts, and check how many of them touch
       the range
   * - ``readpeak MIN``
     - at least ``MIN`` distinct read IDs outstanding at once since the
       last ``arclear``
   * - ``moving OFF 0|1 GAP``
     - read a register twice ``GAP`` cycles apart and check whether it
       changed
   * - ``cycles LABEL``
     - show the current cycle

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
     - ``dv/msm/tests/cases/w384``, BLS12-381 at ``FIELD_W`` 384
   * - ``make test-msm-top-384-ci``
     - ``MSM_CI_384_CASES`` (``w384/bls_ci_n2``), in CI
   * - ``make test-msm-perf``
     - ``dv/msm/tests/cases/perf``, thousands of points with memory latency
       of 150 cycles and 20% ready stalls
   * - ``make test-msm-top-verilator``
     - ``MSM_VERILATOR_CASES`` under Verilator

``MSM_TOP_CASES`` names a subset of the cases of the first two targets.
``make test-msm-top`` and ``make test-msm-top-384-ci`` are part of
``make test`` and CI. The whole full-width set takes about 1,100 s of CPU,
more than CI can spare, so CI runs one short full-width case. The Verilator
target reads its own list of known failures,
``dv/msm/known_failures_verilator.txt``.

The Verilator runs of ``make test-msm-top-verilator`` and ``make
coverage-msm`` go on past a failed assertion, so that every check is
reported and the coverage data is written, and Verilator then exits with
0. The runner is therefore given ``--error-line`` and fails a case whose
log holds an error message of Verilator, which a failed RTL assertion
prints. In a copy of the tree with the condition of
``a_abort_clears_enable`` in ``bnt_msm_csr.sv`` inverted
(``o_abort |-> o_enable``), ``make coverage-msm
MSM_COVERAGE_CASES=abort_before`` failed the case and the target. The
assertion failed at time 2710 (cycle 270, after the abort written at
cycle 267), all 75 checks of the testbench passed, and the runner printed
``abort_before: fail: 75 checks passed, 0 failed, exit 0, 1 error line,
the first:`` followed by the assertion message. The same run without
``--error-line`` passed. The unit benches keep Verilator's default error
limit and stop at the first failed assertion with exit code 1, which fails
the bench. With ``a_alloc_free`` in ``bnt_msm_dma.sv`` inverted in the same
copy, ``make coverage-msm-unit-stream-64`` stopped at time 115 and failed.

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
     - ``w384/*`` except ``w384/bls_ci_n2``
   * - full width, short scalars
     - ``0x1ffffffffe1`` (41 bits, W = 5 in two passes), on BLS12-381 at
       ``FIELD_W`` 384
     - 10
     - 4
     - 16
     - ``w384/bls_ci_n2``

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
   * - ``read_error_scalars_slverr_second_pass``
     - SLVERR on the scalars of a middle chunk in the second pass (the
       first pass reads them with OKAY), with a job queued behind it that
       runs to DONE without a register access
   * - ``read_error_points_decerr_last_pass``
     - DECERR on the point of the partial last chunk in the last pass,
       with a job queued behind it
   * - ``write_error_result_next_queued``
     - DECERR on the result write, with a job queued behind it
   * - ``queue_error_fetch_next_queued``, ``queue_error_status_next_queued``
     - DECERR on a descriptor fetch and SLVERR on a status write, each
       with a job queued behind it that is not fetched and writes no
       status for 300 cycles, then both jobs complete in ring order once
       ``CTRL.ENABLE`` is set
   * - ``queue_error_status_abort``
     - abort in the first pass of a job whose ABORTED status write then
       returns SLVERR, with a job queued behind it. ``STATUS.BUSY`` stays
       set, and once enabled the kept ABORTED word is written with no
       read of the job's descriptor, points or scalars and no result write.
       Then DECERR on the status write of a DONE job and ``CTRL.ABORT``
       while its word is kept, which writes no status and leaves DONE
   * - ``fetch_stop_sweep``
     - two jobs queued at a time, with ``CTRL.ENABLE`` cleared, and then
       ``CTRL.ABORT`` written, at each of 0 to 30 cycles after the first
       job's status write is accepted, so that one access meets the
       second job's fetch as it is decided. The second job ends DONE, or
       ABORTED after an abort, and every job completes once enabled
   * - ``outcomes_back_to_back``
     - BAD_DESC, NON_CANONICAL, AXI_ERROR (DECERR on a point read) and two
       DONE jobs, one without the IRQ bit, queued with one head write
   * - ``abort_queued_before_fetch``
     - abort with a job in the ring and ``CTRL.ENABLE`` clear, which
       fetches nothing, writes no status and changes no register, and the
       job runs to DONE once enabled
   * - ``abort_first_pass_streaming``
     - abort in the first pass of 200 points with 150-cycle reads and 20%
       stalls, 20 cycles after the eleventh chunk's point read, while
       ``PERF_ACC_CYCLES`` counts, and no second pass read
   * - ``abort_between_passes_drain``
     - abort 650 cycles after the first pass's last point read, while
       ``PERF_ACC_CYCLES`` still counts, and no second pass read
   * - ``abort_between_passes_reduction``
     - abort 1,200 cycles after the first pass's last point read, after
       ``PERF_ACC_CYCLES`` has stopped and before the second pass reads,
       with ``PERF_ACC_ADDS`` equal to the model's count for the first
       pass's windows
   * - ``abort_last_pass_combination``
     - abort 4,000 cycles after the last pass's last point read, after
       ``PERF_ACC_CYCLES`` has stopped and with no result write, with
       ``PERF_ACC_ADDS`` equal to the model's count for every window
   * - ``abort_status_write``
     - abort with the status write's response held back, after which the
       job keeps DONE and its result with one status write, and
       ``CTRL.ENABLE`` is clear
   * - ``split_4k_chunks``
     - points at offsets 0xf80 and 0xc00 of a page and scalars at 0xfc0
       and 0xf00, so chunks cross 4 KiB boundaries, with exactly two
       bursts a pass touching the beats on either side of the first
       boundary inside a chunk, reordered reads and 10% stalls
   * - ``read_ids_all_in_use``
     - reads answered after 1,000 cycles with reordering across IDs, and
       chunks split at 4 KiB, needing all 31 data read IDs outstanding at
       once (a known failure, see Results)
   * - ``adder_special_operands``
     - three jobs with small scalars, so that buckets collide. In the
       first, placed by hand, one bucket takes P, P, -P and -P from memory
       and then another point, one takes a point with digits 5 and -5 and
       then another point, points are doubled, a point and its negation
       empty a bucket in two windows, and points at infinity lie among
       them. The second repeats one point with digits 1 to 3 and -1 to
       -3, and the third has negated pairs with digits 7 and -7
   * - ``queue_error_fetch``, ``queue_error_status``
     - SLVERR and DECERR on descriptor fetches and on status writes,
       ``QERR_INFO``, ``QERR_ADDR``, ``RING_TAIL``, ``STATUS``, the
       interrupt, and after ``CTRL.ENABLE`` the job fetched again, or its
       kept status word written with no read of its data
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
   * - ``w384/bls_ci_n2``
     - BLS12-381 with two points and a short scalar modulus on the
       default windows, the full-width case of CI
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
     - the seven builds, ``CAPS``, ``FIELD`` and ``SCALAR`` in every case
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
     - ``noncanon_*``, ``read_error_*``, ``write_error_result*``,
       ``abort_*``, ``bad_desc_*``, ``outcomes_back_to_back``
   * - Ordering
     - every case (traffic checks), ``queue_error_status``
   * - Abort and queue errors
     - ``abort_*``, ``queue_error_*``
   * - Interrupt
     - ``interrupt``, every job's check
   * - Memory traffic
     - every case (traffic checks), ``n17_odd`` and ``n15`` (no read past
       the last item), ``memory_slow_stalls``, ``split_4k_chunks``,
       ``read_ids_all_in_use``
   * - Method
     - ``digits_*``, ``scalars_*``, ``build_*``, ``perf_counters``,
       ``points_*``, ``point_repeated``, ``adder_special_operands``
   * - Performance
     - ``perf/*``, which report figures and check none against a target

Rules and cases
~~~~~~~~~~~~~~~

The rules below each need a case of their own, because the traffic checks
of every case do not reach them. Each outcome code of the Job outcomes
section is written by at least one case.

.. list-table::
   :header-rows: 1

   * - Rule
     - Cases
   * - DONE
     - every ``n*`` case, and the jobs after each error and abort
   * - NON_CANONICAL
     - ``noncanon_*``, ``outcomes_back_to_back``
   * - AXI_ERROR
     - ``read_error_*``, ``write_error_result*``, ``outcomes_back_to_back``
   * - ABORTED
     - ``abort_*`` except ``abort_status_write``, ``abort_idle`` and
       ``abort_queued_before_fetch``
   * - BAD_DESC
     - ``bad_desc_*``, ``outcomes_back_to_back``, ``queue_error_status``
   * - SLVERR on a descriptor fetch, a queue error
     - ``queue_error_fetch``, ``interrupt``
   * - DECERR on a descriptor fetch
     - ``queue_error_fetch``, ``queue_error_fetch_next_queued``
   * - SLVERR on a scalar read
     - ``read_error_scalars_slverr_second_pass``
   * - DECERR on a scalar read
     - ``read_error_scalars_decerr``
   * - SLVERR on a point read
     - ``read_error_points_slverr``
   * - DECERR on a point read
     - ``read_error_points_decerr_last_pass``, ``outcomes_back_to_back``,
       ``w384/bls_read_error``
   * - SLVERR and DECERR on the result write
     - ``write_error_result``, and DECERR with a job queued behind in
       ``write_error_result_next_queued``
   * - SLVERR and DECERR on a status write, a queue error
     - ``queue_error_status``, and SLVERR with a job queued behind in
       ``queue_error_status_next_queued``
   * - After an error or an abort the block goes on with the next
       descriptor
     - ``read_error_*_pass``, ``write_error_result_next_queued``,
       ``outcomes_back_to_back``
   * - After a queue error the block stops fetching, and fetches from
       ``RING_TAIL`` once enabled
     - ``queue_error_*``
   * - After a failed status write the job keeps its outcome, stays in
       flight and is not run again
     - ``queue_error_status*``
   * - No descriptor fetch later than the cycle after the access that
       clears ``CTRL.ENABLE`` or writes ``CTRL.ABORT``
     - ``fetch_stop_sweep``, and every case through the traffic checks
   * - Abort before the descriptor fetch
     - ``abort_queued_before_fetch``, ``abort_idle``
   * - Abort during the descriptor fetch
     - ``abort_fetch``
   * - Abort while the first pass streams in
     - ``abort_before`` (before any data), ``abort_first_pass_streaming``
   * - Abort in a later pass
     - ``abort_during``
   * - Abort in the drain between passes
     - ``abort_between_passes_drain``
   * - Abort during reduction, after a pass has drained and before the
       next pass reads
     - ``abort_between_passes_reduction``
   * - Abort during the combination, after the last pass and before the
       result write
     - ``abort_last_pass_combination``, ``abort_after_accumulation`` (the
       default windows)
   * - Abort during the result write
     - ``abort_result_write``
   * - Abort during the status write
     - ``abort_status_write``
   * - Bursts split at 4 KiB, chunks of a pass read in full
     - ``split_4k_chunks``, ``read_ids_all_in_use``, and every case
       through the memory model's check
   * - At most 32 reads outstanding, read data reordered across IDs
     - every case with reordering through the memory model's check,
       ``read_ids_all_in_use``
   * - P + P in the adder
     - ``point_repeated``, ``adder_special_operands``
   * - P + (-P) in the adder, through memory and through negative digits
     - ``points_negated_pairs``, ``adder_special_operands``
   * - The identity as an operand, after a bucket has cancelled
     - ``points_negated_pairs``, ``adder_special_operands``
   * - Points at infinity issue no accumulation
     - ``points_infinity``, ``adder_special_operands`` (with
       ``PERF_ACC_ADDS``)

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
- The Method section's digits run from -(2^(c-1) - 1) to 2^(c-1), so a
  digit of -2^(c-1) cannot occur. ``digits_half_window`` takes the window
  value 2^(c-1) + 1 for the most negative digit.
- A register write that is ignored (ring registers while enabled or busy,
  ``RING_HEAD`` not below ``RING_SIZE``) completes without ``PSLVERR``,
  because only unmapped offsets are given one.
- An abort that meets the status write outstanding leaves the job with
  the outcome being written (DONE in ``abort_status_write``) and with one
  status write, because the status word is written in one write and a job
  that was already ending keeps its own status.
- A job whose status write failed has run to its end, so its
  accumulations count in ``PERF_ACC_ADDS``, and they count again when the
  job runs again after ``CTRL.ENABLE`` is set.
- Each beat of a chunk is read by exactly one burst in each pass. A chunk
  across a 4 KiB boundary therefore gives exactly two bursts a pass that
  touch the beats on either side of it, wherever else its bursts are
  split.
- The specification bounds the reads outstanding at 32 and does not
  require the block to reach that bound. ``read_ids_all_in_use`` asks
  for all 31 data read IDs at once to show that the pool can be
  exhausted, and its failure is not a departure from the specification.
- The phase of a job at an abort is seen at the ports through the reads
  of its first scalar beat, one a pass, and through ``PERF_ACC_CYCLES``,
  which counts from the start of each pass to the end of its drain. The
  reduction after the last pass and the combination cannot be told apart
  there, so ``abort_last_pass_combination`` is placed by its cycle count,
  433 cycles before the result write of the same job run without an
  abort at the same seed, after the last pass has drained.

Results
-------

``make test-msm-top`` passed all 59 cases (1,226 s of CPU time in the
runs) in a run of ``.ci/run`` in a clean clone of the final tree. After
the changes for the top level's synthesis (the loader's registered release
readiness, the descriptor address and the CSR's read and retry registers)
it passed the 59 cases of that revision again (1,065 s of CPU time in
the runs), and ``make test-msm-top-verilator`` was not run again. The
full-width cases and the performance runs are listed under Performance and
full-width runs below. ``make test-msm-top-verilator`` passed its five
cases on the current RTL after a build of 727 s, with a failing RTL
assertion counted as a failure. On the top level as first integrated they had
failed the three reset checks of the first clock edge, where the random
start state left ``o_axi_awvalid`` and ``o_axi_bready`` high.
``memory_slow_stalls`` requires at least 5 AR stall cycles,
because an earlier run saw 9 against a minimum of 10. The minimum only
guards against a run too quiet to test the stall counters.

After the queue began to keep a failed status word and to gate its
descriptor fetch with the enable, ``make test-msm-top`` passed 75 of the
76 cases, ``read_ids_all_in_use`` failing as listed (711 s of CPU time in
the runs). ``make test-msm-top-verilator`` with ``MSM_VERILATOR_CASES``
naming ``fetch_stop_sweep``, ``queue_error_status`` and
``queue_error_status_abort`` passed the three (a build of 12 minutes, 171 s
of CPU time in the runs), with ``queue_error_status_abort`` before its
second step was added. On the queue before that change, with the
testbench and case generator of the change, ``queue_error_status_abort``,
``fetch_stop_sweep``, ``queue_error_status`` and
``queue_error_status_next_queued`` fail. In ``fetch_stop_sweep`` the fetch
of the second job appeared on AR two cycles after the access once in each
sweep, and ``queue_error_status_abort`` ended DONE after a second run of
the job. The whole set on that queue, with a probe assertion that the DMA
took the fetch in the first cycle of the fetch state, passed 73 of its 74
cases, ``read_ids_all_in_use`` failing as listed, so no fetch waited for a
data read in the AR register.

The fifteen cases from ``read_error_scalars_slverr_second_pass`` to
``adder_special_operands`` in the case table ran on the RTL of this
revision with ``make test-msm-top`` and ``MSM_TOP_CASES`` naming them, one
at a time. Fourteen passed, and ``read_ids_all_in_use`` failed as listed
in ``dv/msm/known_failures.txt`` (280 s of CPU in the runs, 458 s of
wall-clock time). The 59 cases before them passed again with the
testbench and case generator of this revision, in three runs of the
target with ``MSM_TOP_CASES`` naming one, 29 and 29 of them (1,063 s of
CPU in the runs). The four abort cases of the table below gave the same cycles with
``SEED`` 2, which changes the random start state. At most 21 data reads, with 21 distinct IDs, were
outstanding at once while reads took 1,000 cycles and every other point
chunk was split at 4 KiB, so the 31 data read IDs were never all in use.
The aborts landed as the table below shows. The last three cases share
one job of 40 points, whose first pass reads end at cycle 146, whose second
pass reads start at cycle 1,880, whose last pass reads end at cycle 3,858
and whose result write starts at cycle 8,304 when it is not aborted.

.. list-table::
   :header-rows: 1

   * - Case
     - Abort at cycle
     - ``PERF_ACC_CYCLES`` over 8 cycles
     - Reads of the first scalar beat
   * - ``abort_first_pass_streaming``
     - 991
     - 716 to 726
     - 1
   * - ``abort_between_passes_drain``
     - 809
     - 665 to 675
     - 1
   * - ``abort_between_passes_reduction``
     - 1,359
     - 801 to 801
     - 1
   * - ``abort_last_pass_combination``
     - 7,871
     - 3,391 to 3,391
     - 3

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

After the loader's release readiness was registered a cycle ahead,
``perf_counters`` failed eight write checks: a status beat was accepted a
cycle before its address, which AXI allows, and the testbench's write
checker had dropped a beat that found no burst. Its bursts were then out of
step, and every later beat was checked against the wrong burst. The
checker now holds such beats until their address arrives, and the case
passes.

Proofs
------

Three units have proofs at small builds, each property also run as an
assertion in a random testbench (``make formal``, ``make formal-sim``).
They are described in the Bandoneon-NTT formal proofs, section MSM engine
proofs.

.. list-table::
   :header-rows: 1

   * - Unit
     - Proved
     - Kind
   * - scheduler
     - one accumulation per bucket between read and write-back, every item
       issued exactly once with its own point, a retry entry with a free
       bucket issued within 2 ``QUEUE_DEPTH`` - 2 cycles and an input item
       within ``QUEUE_DEPTH`` + 1
     - unbounded, ``QUEUE_DEPTH`` 3, 4 and 8
   * - reducer
     - no chain RAM read of an entry with an addition pending, R after T
       in every chain and U after V in every window
     - unbounded, four builds of ``WINDOWS_PER_PASS`` and
       ``REDUCE_SEGMENTS``
   * - loader
     - release in index order, each item once, ``o_done`` after all N
     - unbounded, every N
   * - loader
     - the lowest offending index reported, nothing released at or after
       an offending or failed item
     - bounded, depth 16 (the first two items of a pass)

Deliberate test bugs
--------------------

The MSM units have their share of the deliberate test bugs of
``mutants/table.csv``: one row for about every 100 lines of logic of each
unit, drawn with ``shuf`` and a fault operator picked by
``mutants/mutants.py``, and each run in a copy of the tree against the
bench, case or proof that its row names. The draw, the run and the proofs
are described in the Bandoneon-NTT test plan, section Deliberate test
bugs.

.. list-table::
   :header-rows: 1

   * - Unit
     - Kind
     - Rows
   * - ``msm_sched`` (scheduler, bucket RAM)
     - control
     - 104 to 108
   * - ``msm_reduce`` (reducer)
     - control
     - 109 to 117, 159, 160
   * - ``msm_stream`` (DMA, loader)
     - control
     - 118 to 126
   * - ``msm_padd`` (point adder)
     - datapath
     - 127 to 130, 132, 133, 136
   * - ``msm_recoder``
     - datapath
     - 134, 135
   * - ``msm_control`` (CSR, queue, controller, top level, package)
     - control
     - 144 to 146, 148 to 155, 157, 158, 161 to 163

That is 50 rows, 41 of them in control logic. Row 131 did not build and
left the table. Rows 147 and 156 left it when the queue came to keep the
word of a failed status write and to offer its descriptor fetch only while
enabled, because their lines were gone. ``mutants.py draw-due`` with seed
1 then drew rows 162 and 163 for ``msm_control``, both in the CSR. The
unit rows are killed by their unit benches, and the rows of
``msm_control`` by the cheapest top-level case at ``FIELD_W`` 64 that
fails on them (``noncanon_first_infinity_y``, ``noncanon_first_y_max``,
``noncanon_outside_bits``, ``interrupt`` and ``registers``), or by the
recoder or bucket RAM bench where a constant function of the package
changes. The rows below are not killed by any simulation.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Outcome
   * - 104
     - the retry queue's slot RAM is one ``FIELD_W`` wider than the data
       written to it and read from it
     - killed by the width check of the scheduler's lint
       (``lint-msm-accum-bnt_msm_sched``)
   * - 107
     - the free-slot search starts two places above the top slot
     - proved equivalent (``sched_free_slot``)
   * - 122
     - the status write is reported done on a write response with no
       write in flight
     - proved equivalent with write responses only for the write in
       flight, the rule that the DMA asserts (``msm_dma_write_response``)
   * - 127
     - the z sum of the adder steps takes its c input, tied to zero, with
       a coefficient of 1
     - proved equivalent (``padd_steps_canonical``)
   * - 130
     - the offset of the y sum grows from 2 to 3 times 3b multiples of q
     - proved equivalent (``padd_steps_canonical``)
   * - 149
     - the loader's abort no longer covers the controller's stop state,
       in which the failure flag is always set
     - proved equivalent (``msm_ctrl_stop``)
   * - 152
     - the reducer sees bucket read data in the accumulation phase as well
     - waived, because the reducer reads that valid only in an assertion,
       which it can only weaken
   * - 154
     - accumulation ends in the first cycle of a pass, and the drain
       waits for the loader instead
     - waived, because the pass ends in the same cycle or one cycle later
       and nothing that the interface specifies changes
   * - 163
     - the CSR's assertion ``a_access_after_setup`` also accepts an access
       after an idle cycle or after another access
     - proved equivalent (``msm_csr_synth``)

The proofs run at the narrow parameters of the table of proofs in the
Bandoneon-NTT test plan, from all-zero registers. The proof of the adder
steps holds every coordinate and product below the modulus, which the
unit asserts for valid operands, and compares the operands and the sum
only with their valids. It reads the changed sums at ``FIELD_W`` 12 and a
modulus of 13, so it does not show the 384-bit sums equal. Without the
valids, the proof of row 130 gave no answer within 600 s at a modulus of
1,021 or within 1,200 s at 127, and at 13 it found the designs different
in the start values of the pipeline registers, before any valid sum.
Row 104 is caught only by the width check of the lint, and its copy
computes the same results. Row 163 lies on a continuation line of an
assertion, which the draw does not recognise as part of one. It weakens a
check of the APB master, and no case on a correct design can fail on it.
It survived ``registers``, ``interrupt``, ``noncanon_first_infinity_y``,
``noncanon_first_y_max``, ``noncanon_outside_bits`` and ``ring_rules``.
Its proof reads the CSR as synthesis does, without assertions, so it
shows that the synthesized logic is unchanged and not that the assertion
still holds.

Before the queue change no run took all 50 rows. Rows 144 to 161 and rows
104, 107, 122, 127 and 130 were run with ``mutants.py run`` on the merged
RTL, together with the NTT rows of the same draw, and every one was
killed, proved equivalent or waived as above (figures in the Bandoneon-NTT
test plan, section Deliberate test bugs). The other unit rows were not run
again here, and ``mutants.py follow`` found each of their lines on the
merged RTL.

After the queue change, the 16 rows of ``msm_control`` and directed rows
``d4`` and ``d5``, which fault the enable gates of the fetch offer and of
the kept status word, were run with ``mutants.py run`` on the changed
queue and its cases. Every row was killed, proved equivalent or waived as
above, and rows 158, ``d4`` and ``d5`` are the rows of the queue (figures
in the Bandoneon-NTT test plan, section Deliberate test bugs). The same
18 rows were run again after ``queue_error_status_abort`` gained an abort
while the status word is kept, with the same outcomes in 173 s (347 s of
CPU). ``make mutants`` then ran all 50 rows and ``d4`` and ``d5`` with
the NTT rows on that RTL, and each MSM row was again killed, proved
equivalent or waived as above.

Not tested
----------

- ``PERF_CYCLES`` and ``PERF_ACC_CYCLES`` are checked only to be nonzero
  after a job, and ``PERF_RETRIES`` is only shown. Their exact values
  depend on the block's timing.
- A write to ``IRQ_STATUS`` in the same cycle as the block sets the bit,
  and a ``PERF_CTRL`` clear in the same cycle as an increment, cannot be
  placed by the script and are not aimed at.
- Wrap-around of the performance counters.
- N above a few thousand, and N = 2^26, at the top level. The loader's
  release order is proved for every N up to 2^26.
- All 31 data read IDs in use at once, which ``read_ids_all_in_use``
  aims at and does not reach.
- An abort inside the drain proper, after the last accumulation of a pass
  has issued and before it is written, cannot be told at the ports from
  one during late accumulation. ``abort_between_passes_drain`` lands in
  one of the two.
- A job with both a failing burst and a non-canonical item, whose outcome
  is free.
- Descriptors changed while the block owns them, and overlapping data,
  whose results are undefined.

Coverage
--------

``make coverage-msm``, which ``make coverage`` runs beside the NTT
engine's coverage, measures line and branch coverage of the MSM RTL and
counts the cover points below, all under Verilator. It builds the
top-level testbench once, at the narrow build, with line coverage
(``--coverage-line``), the cover properties (``--coverage-user``) and
the cover module ``dv/msm/tb/bnt_msm_cover.sv``, which is bound into the
scheduler, the reducer's chains, the point adder, the controller, the
queue and the DMA. It runs the cases of ``MSM_COVERAGE_CASES`` on that
build, and beside them builds and runs the unit benches of
``MSM_COVERAGE_UNITS`` with the same options, one at a time. The data
files are merged with ``verilator_coverage`` and reported by
``dv/coverage/coverage_report.py``, the NTT engine's report, with the
figures of every file in ``rtl/msm``. The report, the merged data, an
annotated copy of each source and the list of uncovered lines and
branches are written to ``build/msm-coverage/report``.

The target fails when a case or a bench fails, when a case or a bench
leaves no data file, when a line of a data file is not parsed, when line
or branch coverage of ``rtl/msm`` is below 90%, when an exclusion matches
no line, when a cover point bin is zero and not listed as a known miss,
or when a counted cover point is missing from the table below or the
reverse. Points are merged over instances, builds and runs, and lines and
branches are counted as the NTT engine test plan describes under Code
coverage.

The files shared with the NTT engine (the multiplier, the FIFO, the RAM
wrapper, the prefix adder, the performance counter and the packages
``bnt_pkg`` and ``bnt_dma_pkg``) are shown apart in the report, without a
limit, and are not part of the figures of the table below. Their limit is
checked by the NTT engine's coverage, which runs them at the NTT engine's
widths. The MSM engine's runs take the multiplier at 64 bits only.

Runs
~~~~

.. list-table::
   :header-rows: 1

   * - Part
     - Runs
   * - top level, narrow build (c 4, K 2, S 2, ``SCALAR_MODULUS``
       ``0xfff1``)
     - the cases of ``MSM_COVERAGE_CASES``
   * - scheduler, ``sched-c4k1``
     - the bench of ``make test-msm-sched-c4k1``
   * - reducer, ``reduce-c5k1s1``, ``reduce-c6k2s8t`` and
       ``reduce-c10k4s16f``
     - the benches of ``make test-msm-reduce-*`` of the same builds: one
       segment with an abort, T steps first, and the fixed order with an
       abort
   * - DMA and loader, ``stream-64``
     - the bench of ``make test-msm-stream-64``

The lists were chosen from a run of 20 cases and 9 benches (the
scheduler at c 6 and K 4, the reducer at c 6, K 3 and S 4, the fixed
order at c 6, K 2 and S 8, and the recoder at the default windows besides
the runs above), which reached the same figures and bins. An earlier run
of 15 other or shared cases added one branch, which only
``ring_back_to_back`` hit (see Uncovered code). The remaining CI cases
have not been run for coverage. The point adder's own bench
(``padd-64``) is left out, because its build holds another twelve
multipliers and cost as much as the top level's, while the top level runs
every line and branch of the adder. ``make coverage-msm-unit-padd-64``
runs it alone. Other benches and cases can be given to the target in
``MSM_COVERAGE_UNITS`` and ``MSM_COVERAGE_CASES``.

Build and run time
~~~~~~~~~~~~~~~~~~

The top level is built once, and every case of the list runs on that
build. Its C++ is compiled without optimization (``COVERAGE_CFLAGS``, as
for the NTT engine) on ``COVERAGE_BUILD_JOBS`` (2) jobs. In the run of the
results below the build took 433 s of processor time (797 s of wall-clock
time on a loaded machine). An earlier build of the same model without the
cover module took 308 s of wall-clock time, of which 107 s were Verilator's
conversion and 191 s the C++ compile, with 333 s of user and 15 s of
system time. The build of ``make test-msm-top-verilator``, optimized on
one thread, had taken 50 minutes.

Of the 116 MB of C++ that Verilator writes for the top level, 101 MB is
the multiplier. Verilator writes the sequential logic of each of the
adder's twelve multiplier instances as functions of their own, with or
without coverage counters in the multiplier, so the multiplier's code is
compiled twelve times and a cycle runs through twelve copies of it. A
Verilator configuration file with ``hier_block`` for ``bnt_mont_mul``,
built with ``--hierarchical``, made Verilator write the multiplier once as
a library (9.5 MB of C++), but the top level still kept its own flat copy
of the multiplier, and the build ended without an executable. The
coverage build therefore uses no hierarchical blocks. The unoptimized
model runs a case in 31 to 132 s of processor time, so the case list is
a chosen subset of the CI cases and not all of them.

Exclusions
~~~~~~~~~~

``dv/msm/coverage/exclusions.txt`` lists every excluded region with its
reason, in the form of the NTT engine's list, and the report prints how
many points each removed and how many of those were hit. Two kinds of
code are excluded.

- Checker state under ``ifndef SYNTHESIS`` that exists only to feed
  assertions.
- Constant functions that compute parameters and tables during
  elaboration and are never called while the simulation runs (the
  package's derived values, the adder's b3 and reduction tables, and the
  recoder's carry threshold).

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements of
``dv/msm/tb/bnt_msm_cover.sv``, bound into the units named below and
labelled ``POINT__BIN``. Verilator counts each in the coverage data
(``--coverage-user``), and the report sums the counts over every run. A
bin is hit when its condition holds in a cycle outside reset.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
     - Counted when
     - Hit by
   * - ``retry_queue``
     - full, rotate, push_at_head_issue, hot_bucket_at_bound
     - in the scheduler, the retry queue is full, a blocked head moves to
       the tail, a stream item for a busy bucket is pushed in the cycle
       that the head issues, or the stream item's bucket is busy while the
       queue is full and its head does not issue
     - the scheduler bench, and ``points_negated_pairs``
   * - ``reduce_pick``
     - t_first, r_first, lowest_chain, lowest_over_turn, wrap,
       r_after_t
     - in the reducer's chains, a T step is chosen while an R step also
       requests, or the reverse, the lowest of several requesting chains
       is chosen, a chain below the round-robin turn is chosen while the
       chain of the turn requests, the turn wraps to a lower chain because
       none at or above it requests, or a chain's R step is chosen in the
       cycle after its T step
     - t_first in ``reduce-c6k2s8t`` (T steps first) only, the others in
       every top-level job, and lowest_over_turn in none
   * - ``adder_input``
     - p_plus_p, p_plus_minus_p, identity_p1, identity_p2
     - an addition enters the adder with projectively equal operands, with
       operands that are each other's negation, or with the identity
       (Z = 0) as its first or second operand
     - every top-level job (doublings and empty buckets), and
       p_plus_minus_p in ``points_negated_pairs``
   * - ``status``
     - done, non_canonical, axi_error, aborted, bad_desc
     - the queue issues a status write with that code
     - the cases of each outcome
   * - ``abort``
     - idle, pass_start, accumulate, acc_drain, reduce, combine, result,
       result_wait, stop, report
     - the job's abort rises while the controller is in that state (idle
       when the queue holds the job before the controller takes it)
     - ``abort_fetch``, ``abort_before``, ``abort_result_write``,
       ``abort_between_passes_drain`` (acc_drain),
       ``abort_between_passes_reduction`` (reduce),
       ``abort_last_pass_combination`` (combine) and ``abort_status_write``,
       and the known misses below
   * - ``axi_error``
     - descriptor, scalars, points, result, status
     - an error response arrives on a read or write of that kind
     - the DMA and loader bench, and ``interrupt``,
       ``read_error_points_slverr``, ``write_error_result`` and
       ``queue_error_status`` (scalars in the bench only)
   * - ``read_split``
     - page
     - the DMA splits a chunk request at a 4 KiB boundary
     - the DMA and loader bench only
   * - ``read_ids``
     - exhausted
     - a chunk request waits with all 31 data IDs in use
     - the DMA and loader bench only

Known misses
~~~~~~~~~~~~

``dv/msm/coverage/known_misses.txt`` lists every bin that no run hits,
with its reason and the case that would hit it. A listed bin that stays at
zero does not fail the run.

- ``abort``: pass_start, result, stop and report. PASS_START, RESULT and
  REPORT last one cycle, so only an abort timed to that cycle can hit them.
  No case aborts a job that has already failed and is draining (STOP).
- ``reduce_pick``: lowest_over_turn. The fixed order of the reducer benches
  (``reduce-c6k2s8f`` and ``reduce-c10k4s16f``) never chose a chain below
  the round-robin turn while the chain of the turn requested, so in these
  runs the fixed order picked exactly as the round robin would.

Results
~~~~~~~

The figures below were measured by ``make coverage-msm
MSM_COVERAGE_JOBS=3`` on the RTL of this revision, with the case and bench
lists of ``dv/msm/coverage/coverage.mk`` (14 cases and 5 benches, all
passing). The top-level build took 438 s of processor time (296 s of
wall-clock time), and the cases 783 s of processor time, the longest
``queue_error_status`` at 121 s.
Files with no points are omitted. The shared files are not in the totals.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branches
   * - ``bnt_msm_buckets.sv``
     - 13/13
     - 12/12
   * - ``bnt_msm_csr.sv``
     - 148/148
     - 75/75
   * - ``bnt_msm_ctrl.sv``
     - 83/83
     - 57/58
   * - ``bnt_msm_dma.sv``
     - 121/121
     - 58/58
   * - ``bnt_msm_loader.sv``
     - 178/178
     - 75/75
   * - ``bnt_msm_padd_linear.sv``
     - 45/45
     - 8/8
   * - ``bnt_msm_padd_steps.sv``
     - 6/6
     - 2/2
   * - ``bnt_msm_queue.sv``
     - 61/63
     - 42/47
   * - ``bnt_msm_recoder.sv``
     - 51/51
     - 23/23
   * - ``bnt_msm_reduce.sv``
     - 31/31
     - 21/21
   * - ``bnt_msm_reduce_chains.sv``
     - 108/108
     - 34/34
   * - ``bnt_msm_reduce_first.sv``
     - 100/100
     - 28/28
   * - ``bnt_msm_reduce_second.sv``
     - 172/172
     - 32/32
   * - ``bnt_msm_sched.sv``
     - 62/63
     - 38/39
   * - ``bnt_msm_top.sv``
     - 6/6
     - 12/12
   * - total
     - 1185/1188 (99.7%)
     - 517/524 (98.7%)

Every cover point bin was hit except the known misses above. The report
also shows the shared files. The FIFO, the RAM wrapper, the performance
counter and the multiplier's points were all hit, except the chunk bound
functions of ``bnt_mul_adder.sv`` (six lines and four branches), which
run during elaboration and which the NTT engine's list excludes.
``bnt_pkg.sv`` shows 14 of 239 lines, because most of its functions are
elaboration constants that the NTT engine's list excludes.

Uncovered code
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - File
     - Code
     - Reason
   * - ``bnt_msm_ctrl.sv``
     - RESULT held for a second cycle
     - the write channel is idle whenever the result is offered
   * - ``bnt_msm_queue.sv``
     - the tail wrapping to 0 after a status write, the FETCH, START and
       STATUS states held for a second cycle, and the default state
     - ``ring_back_to_back`` wraps the ring but is not in the coverage
       list, because it takes 224 s of processor time. The DMA takes a fetch, the controller takes a job and the
       DMA takes a status write in the first cycle they are offered,
       because nothing else is in flight then. The default arm is
       unreachable.
   * - ``bnt_msm_sched.sv``
     - the negation of y = 0
     - no point of a curve without points of order 2 has y = 0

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
     - 194,136
     - 194,139
     - 134,583
     - 106,331
     - 124,917
     - 6,889
     - 69.3%
     - 85.1%
     - 14 s
   * - ``perf_n2048_small_windows``
     - pass, DONE
     - 152,188
     - 152,190
     - 8,673
     - 8,537
     - 146,943
     - 6,170
     - 5.7%
     - 5.8%
     - 9 s
   * - ``perf_4096_r``
     - pass, DONE
     - 194,819
     - 194,821
     - 134,597
     - 106,345
     - 125,603
     - 6,886
     - 69.1%
     - 84.7%
     - 17 s
   * - ``perf_2p16_r``
     - pass, DONE
     - 2,014,147
     - 2,014,149
     - 1,729,439
     - 1,701,187
     - 1,944,928
     - 111,099
     - 85.9%
     - 87.5%
     - 113 s

Where the cycles go
~~~~~~~~~~~~~~~~~~~

At N = 4,096, 69,223 cycles of ``perf_n4096`` (36% of the job) lie
outside accumulation (``PERF_CYCLES`` - ``PERF_ACC_CYCLES``), and the
28,252 additions of reduction and combination (``PERF_ADDS`` -
``PERF_ACC_ADDS``) issue in them. This agrees with the reducer's own
figures in the MSM engine architecture (six passes of 6,309 cycles, a last
pass of 5,225 and a combination of 25,669, which add up to 68,748), and it
does not depend on N. Of the 124,917 accumulation cycles, 18,586 (15%)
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

``make test-msm-perf-2p16`` measures an adder utilization of 85.9%
(85.86%) at N = 2^16, which meets the target of at least 85% by 0.9
points. The 69,222 cycles outside accumulation are the same as at
N = 4,096 and take 3.4% of the job. The 243,741 accumulation cycles that
issue nothing take 12.1%, so at this N accumulation loses the most. At the loader's rate the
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
on BLS12-381 at ``FIELD_W`` 384, each on the default build except
``bls_ci_n2``.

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
   * - ``bls_ci_n2``
     - 2, with scalars whose digits are nonzero in all five windows
     - 20 and 10 cycles, none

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
     - 69,766
     - 28,278
     - 26
     - 957
     - 0
     - 40.5%
     - 2.7%
     - 293 s
   * - ``bls_n17``
     - pass, DONE
     - 70,430
     - 28,638
     - 386
     - 1,621
     - 8
     - 40.7%
     - 23.8%
     - 327 s
   * - ``bls_negated_pairs``
     - pass, DONE
     - 71,121
     - 28,668
     - 416
     - 2,312
     - 210
     - 40.3%
     - 18.0%
     - 259 s
   * - ``bls_n300``
     - pass, DONE
     - 82,654
     - 36,035
     - 7,783
     - 13,431
     - 502
     - 43.6%
     - 58.0%
     - 233 s
   * - ``bls_infinity``
     - pass, DONE twice
     - 139,821
     - 56,920
     - 416
     - 2,203
     - 9
     - 40.7%
     - 18.9%
     - 571 s

A job of one point takes 69,766 cycles at ``FIELD_W`` 384, close to the
69,222 cycles outside accumulation of every job at ``FIELD_W`` 64, as the
Performance section of the specification expects. The wall times were
taken on a heavily loaded machine.
``bls_read_error`` (73 checks, 383 s) and ``bls_non_canonical`` (161 s)
passed as well and show no counters. All seven cases of the target passed
in one run of the target on two jobs (1,454 s of CPU time in the runs).

``make test-msm-top-384-ci`` runs ``bls_ci_n2`` alone, the one full-width
case in CI. It passed its 61 checks on the RTL of this revision, in 415 s
of wall-clock time and 141 s of CPU on a shared machine with a load average
of about 47. Its job takes 16,021 cycles (``PERF_CYCLES``, with 5,435
additions). The figures below were taken on the RTL just before this
revision, whose job took 16,019 cycles. The same target took 247 s and
116 s of CPU there. Runs of the same build took about 57 s of CPU with a
script that ends at once and about 108 s with one that idles for 5,000
cycles without a job, so most of the case's time goes to compiling and
starting the run, and a shorter job would save little. In one run of
``make test-msm-top-384`` with both cases under the same load,
``bls_ci_n2`` took 128 s of CPU and ``bls_n1`` on the default build 188 s.

Layout and netlists
-------------------

``make pnr`` lays out the MSM engine's blocks beside the NTT engine's, each
from its own ``syn/pnr/BLOCK/config.mk`` and its constraints in
``syn/BLOCK.sdc``. The full engine holds twelve 384-bit multipliers in its
point adder, some six million cells, so the top level is laid out at a
reduced size and every unit on its own at the full build's parameters,
the point adder as its multiplier and as its logic outside the
multipliers, and the bucket RAM at 64 points. ``make pnr-BLOCK`` runs one block, and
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
   * - ``bnt_msm_padd_steps``
     - the point adder without its multipliers, ``FIELD_W`` 384, BLS12-381
     - none
   * - ``bnt_msm_csr``, ``bnt_msm_queue``, ``bnt_msm_ctrl``,
       ``bnt_msm_dma``, ``bnt_msm_recoder``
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

Each row is from the one run of ``make pnr`` in a clean clone of this
tree that the Bandoneon-NTT test plan gives in its section Layout sign-off
at both corners, where the slacks of every block at both corners are
listed, and each equivalence proof is from the same run. Every block that
had been laid out before gave the slacks and cell count of its earlier
layout on the same RTL and settings, except the 384-bit multiplier, whose
hold is now repaired to a margin of 20 ps. Slacks are after routing and
extraction, setup at the WC corner and hold at the BC corner.
Cells include the buffers of timing repair, the hold buffers among them.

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
     - +289.0
     - +5.8
     - 561,306 (36 macros)
     - 252,856, 33.8%
     - 0, 0
     - 10.1 min
     - not proved: no answer (the checker found no relation between the registers) after 2,643 s, a failure
   * - ``bnt_msm_csr``
     - +963.5
     - +14.5
     - 5,698
     - 1,255, 56.3%
     - 0, 0
     - 0.8 min
     - proved, 4 s
   * - ``bnt_msm_queue``
     - +772.4
     - +18.8
     - 4,142
     - 2,349, 17.4%
     - 0, 0
     - 0.7 min
     - proved, 1 s
   * - ``bnt_msm_ctrl``
     - +694.5
     - +21.6
     - 13,807
     - 6,804, 21.9%
     - 0, 0
     - 1.2 min
     - proved, 2 s, unknown RTL values as don't care
   * - ``bnt_msm_dma``
     - +210.5
     - +17.1
     - 37,395
     - 15,790, 26.5%
     - 0, 0
     - 1.8 min
     - proved, 6 s, unknown RTL values as don't care
   * - ``bnt_msm_loader``
     - +650.1
     - +19.1
     - 41,570 (20 macros)
     - 53,229, 18.6%
     - 0, 0
     - 1.8 min
     - proved, 15 s, unknown RTL values as don't care
   * - ``bnt_msm_recoder``
     - +884.5
     - +14.5
     - 10,165
     - 2,786, 43.0%
     - 0, 0
     - 1.1 min
     - proved, 3 s
   * - ``bnt_msm_sched``
     - +609.7
     - +17.8
     - 46,195 (34 macros)
     - 43,492, 21.1%
     - 0, 0
     - 2.0 min
     - proved, 24 s
   * - ``bnt_msm_buckets``
     - +1,512.2
     - +22.9
     - 19,006 (18 macros)
     - 23,818, 25.5%
     - 0, 0
     - 1.1 min
     - proved, 2 s
   * - ``bnt_msm_reduce``
     - +548.5
     - +20.1
     - 103,595 (106 macros)
     - 104,155, 27.1%
     - 0, 0
     - 3.4 min
     - proved, 10 s
   * - ``bnt_msm_padd_steps``
     - +2.2
     - +11.7
     - 476,786
     - 246,649, 22.3%
     - 0, 0
     - 16.3 min
     - proved, 142 s
   * - ``bnt_mont_mul_384``
     - +1,461.6
     - +13.4
     - 588,964
     - 155,287, 55.3%
     - 0, 0
     - 10.1 min
     - proved, 955 s, beside other runs

On the RTL before this revision, the reduced top level's synthesis gave
450,372 cells and a worst setup slack of -59.9 ps by ideal clocks, on one
path from the queue's ring tail to its descriptor address register. Layout
repaired it, and the routed block met setup with +261.0 ps. This
revision builds that address from a 16-bit sum, and its reduced top level
synthesizes to 450,980 cells with a worst setup slack of +34.5 ps
(``make synth-msm-reduced``). The reduced top level of this tree, with the
reducer's chains split as well, gave the layout row above.

On the RTL before this revision the loader missed hold in both of its
runs. Its hold repair, first by the flow alone and then to a margin of
20 ps with the second repair, left -29.4 ps and then -17.1 ps at the BC
corner (two endpoints, a total of -25.0 ps), on paths from the beat input
to the write pins of the register files, which hold for 50 ps. The
settings of the second run meet hold on the loader of this revision
(+19.1 ps), whose netlist differs by the registered release readiness.

The 384-bit multiplier missed hold by 0.12 ps on one endpoint at the BC
corner while its hold was repaired to a margin of zero, like the 256-bit
multiplier's, and meets it with a margin of 20 ps. The point adder's
steps, the adder without its twelve multipliers, missed setup at WC by
121 ps after routing with setup repaired to zero, on input paths that
hold repair had filled with buffers, and meet it by 2.25 ps with a setup
margin of 150 ps. The controller (-37.9 ps) and
the bucket RAM (-76.8 ps) missed hold in their first runs, with the flow's
hold repair alone, and met it with the second repair.

The hold buffers make up most of the cells of the units with registered
inputs: the reducer had 20,695 cells in synthesis and 101,691 after
layout on the RTL before this revision, and the DMA 17,074 and 37,395. Their input delays are timed from
an ideal clock, so every input path into a register must be delayed by
about the clock tree's insertion delay. In the top level these paths come
from registers on the same clock tree.

The proofs of the reduced top level, the controller, the DMA and the
loader take unknown RTL values as don't care. In the loader one source is the three-entry output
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
     - synthesized, 450,980 cells
     - passed, 168 checks, among them the three exits from reset with
       every control output known, 26 s of wall time and 50 s of CPU in
       the simulator (on the RTL before this revision, 450,372 cells,
       passed with the same 168 checks)
   * - ``make gls-msm``
     - routed, 561,306 cells
     - passed, 168 checks, the three exits from reset among them, 16 s of
       wall time and 31 s of CPU in the simulator
