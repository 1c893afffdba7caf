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

Readings of the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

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
