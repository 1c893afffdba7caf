Design review
=============

The plan was reviewed twice by readers who had only the requirements and
the plan. Each finding below is a concrete case that broke the plan, with
the fix that the design carries and the test or run that covers it. Test
names are cases in ``dv/tests/cases`` run by ``make test``, unless a make
target is named. A finding marked open is also in the known issues of the
README.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 30 26

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - R1
     - MontMul(1, 1) came out one too large, as did (2, 3), (P-1, P-1) and
       most random pairs, because the carry out of the discarded low half
       was counted twice.
     - wrong result, critical
     - The top columns of the low half of A·B go into the same tree as the
       low rows of Mb·P, and the carry is taken as a ceiling with a
       rounding constant. There is no separate nonzero test of the low half.
     - ``make test-mul`` (those operands and random pairs at 16, 32, 64 and
       256 bits), ``mont_edge_w16``, ``mont_edge_w64``, ``mont_edge_w256``
   * - R2
     - Back-to-back resident jobs of different layouts or sizes: the next
       job's load overwrote the previous result before it was stored.
     - wrong result, critical
     - A resident load starts only after the previous store has read the
       whole buffer.
     - ``mixed_stream``, ``random_w16_o6_l2``, ``random_w256_o6_l1``,
       ``random_w32_o7_l4``, ``random_w64_o5_l4``
   * - R3
     - Twiddle factors were overwritten while still to be read, in the row
       pass of a large job and by the table build of a job that follows an
       inverse coset job.
     - wrong result
     - Each twiddle buffer has an owner. A coset job holds both buffers
       until it ends, and the next build waits. The four-step interlock is
       not built.
     - ``roundtrip_w256``, ``coset_mix_w64_l4``, ``coset_mix_w16_l1``
       (coset, inverse coset and plain jobs back to back); the four-step
       part is open
   * - R4
     - Table seeds built by dependent multiplications cost a multiplier
       latency per seed.
     - missed target
     - The twiddle unit builds every table with a doubling ladder whose
       rounds are independent products, one per cycle from the fifth round
       on.
     - ``make test-twiddle`` measures 4,269 cycles for the tables of a
       2^12-point job
   * - R5
     - A write error on the last burst of job k while an in-place job k+1
       had already written its output: restarting k+1 read its own output.
     - wrong result
     - Only the failing job ends with an error. Later jobs are never
       restarted.
     - ``write_error_chain`` (a write error on the last burst of one job,
       followed by an in-place job and a job of another size, which both
       complete), ``axi_write_error``
   * - R6
     - A pointwise job read a buffer before the forward job writing it had
       issued its writes.
     - wrong result
     - A job whose source overlaps the destination of an earlier job in
       flight reads nothing until that job's writes are acknowledged.
     - ``mixed_stream``, ``append_while_busy``, ``pointwise_chain``,
       ``random_w16_o6_l2``
   * - R7
     - With two descriptors in the queue, back-to-back 2^12-point jobs
       could not overlap load, compute and store.
     - missed target
     - The queue keeps three jobs in flight.
     - ``perf_l4_o12`` (job period 6,177 cycles)
   * - R8
     - In a large job the lowest offending element was not in the first
       batch, and the wrong index was reported.
     - wrong status
     - The index is the lowest over the whole source.
     - ``non_canonical``, ``non_canonical_spread`` for resident jobs; the
       four-step path is open
   * - R9
     - An inverse coset 2^20-point job needed about 8,192 twiddle products
       per 6,656-cycle batch.
     - missed target
     - The coset factor is folded into the inter-pass factor and a column
       table.
     - open, the four-step path is not built
   * - R10
     - A lone 2^12-point job takes well over 7,000 cycles, because its data
       crosses the bus twice.
     - target reading
     - The target is read as the period of back-to-back jobs. The single-job
       latency is reported beside it.
     - ``perf_l4_o12`` (13,224 cycles for a lone job, listed in the known
       issues)
   * - R11
     - The full-width multiplier is far above the 40,000 cells that one
       layout run takes.
     - release gate
     - Layout takes the multiplier at a reduced width and its full-width
       parts as units. Full width goes through synthesis and timing.
     - ``make synth-mul``; layout is open
   * - R12
     - A four-step tile with 64-byte aligned addresses could cross a 4 KiB
       boundary.
     - protocol violation, minor
     - Four-step jobs need 256-byte alignment, and every burst is split at
       4 KiB.
     - the memory model's 4 KiB assertion in every case; the four-step rule
       is open
   * - R13
     - A 2^24-point job is about 60 million cycles.
     - test cost
     - A long simulation target outside the per-landing run.
     - open, the four-step path is not built

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 30 26

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - S1
     - A transform above 2^12 points with layout 0 was rejected, although
       whole 256-byte tiles can give the bit-reversal permutation.
     - missing feature
     - The specification accepts both layouts for every size. The plan adds
       a bit-reversal pass that exchanges groups of whole tiles.
     - open, the four-step path is not built
   * - S2
     - Two jobs rejected for non-canonical input each kept a twiddle buffer,
       and a third job waited forever.
     - hang
     - A job releases its twiddle buffers when it ends with any status.
     - ``non_canonical`` (two rejected jobs, then a job that completes)
   * - S3
     - A multi-chunk pointwise job and a coset job each held one twiddle
       buffer and waited for the other.
     - hang
     - Twiddle buffers are granted in job order, and a job claims every
       buffer it needs at once.
     - ``coset_mix_w64_l4``, ``coset_mix_w16_l1`` (coset jobs claiming two
       buffers between plain jobs); the sequencer ownership proof
       (``make formal``, ``seq.owners``); multi-chunk pointwise jobs are not
       built
   * - S4
     - The coset column table of a 2^21-point job did not fit beside the
       2^12-point stage tables.
     - wrong result
     - Tables are built per pass, and the pass that applies the column
       coset factors holds only its own stage tables and the coset table.
     - open, the four-step path is not built
   * - S5
     - A large job whose destination started 1,024 bytes after its source
       read its own results and reported done.
     - wrong result
     - A job above 2^LOG_ONCHIP elements whose source partly overlaps its
       destination is a bad descriptor.
     - open, such jobs are bad descriptors in this build for their size
       alone
   * - S6
     - Two N=2 jobs to one destination: the later job's write could land
       first.
     - wrong result
     - A job whose destination overlaps an earlier job's destination writes
       nothing until that job's writes are acknowledged. The write DMA also
       takes one store at a time and ends it only when every response is
       in, which orders such writes by itself. A probe that removed the
       sequencer's check therefore passed every case.
     - ``mixed_stream``, ``same_dst_order``
