Design review
=============

Each finding below is a concrete case that breaks the design, with the fix
that the design carries and the case or run that covers it. Findings R, S
and T come from three reviews of the plan against the requirements, the
third limited to the four-step path, and findings A from the RTL.

A name in the last column is a top-level case in ``dv/tests/cases`` unless
a make target, a proof or an assertion is named. The cases run under
``make test``, except the seven longest four-step cases of the full build
(``fs_full_2p13``, ``fs_full_2p16``, ``fs_coset_full_2p13``,
``fs_l0_full_2p13``, ``fs_sweep_o8_w256_l4``, ``fs_sweep_o12_w256_l4`` and
``pw_s3_w256_o12_l4``), which run under ``make test-release``. A finding
whose fix leaves a limit or an unfinished run is also listed in the known
issues of the README.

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
     - ``make test-mul`` (those operands and random pairs at 16, 32, 64,
       256 and 384 bits and with the 62-bit MSM test prime),
       ``mont_edge_w16``, ``mont_edge_w64``, ``mont_edge_w256``
   * - R2
     - In back-to-back resident jobs of different layouts or sizes, the
       next job's load overwrote the previous result before it was stored.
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
       until it ends, and the next build waits. In a four-step pass the
       twiddle unit writes a batch's factor table only after the address
       generator reports the previous table used, and a scale pass waits
       until the table is complete.
     - * ``roundtrip_w256``, ``coset_mix_w64_l4``, ``coset_mix_w16_l1``
         (coset, inverse coset and plain jobs back to back)
       * ``fs_full_2p13``, ``fs_full_2p16``, ``fs_o5_w32_l2``,
         ``fs_o8_w32_l1``, ``fs_perf_2p20``
       * ``make test-twiddle`` (a late use of a table) and ``make test-agen``
         (a late ready)
   * - R4
     - Table seeds built by dependent multiplications cost a multiplier
       latency per seed.
     - missed target
     - The twiddle unit builds every table with a doubling ladder whose
       rounds are independent products, one per cycle from the fifth round
       on.
     - ``make test-twiddle`` measures 4,352 to 4,390 cycles for the tables of a
       2^12-point job and fails a build above 6,144 cycles
   * - R5
     - A write error hit the last burst of job k after an in-place job k+1
       had written its output, and restarting k+1 read its own output.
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
     - ``perf_l4_o12`` (the job period is given in the measured results of
       the README)
   * - R8
     - In a large job the lowest offending element was not in the first
       batch, and the wrong index was reported.
     - wrong status
     - The index is the lowest over the whole source. A four-step job reads
       the rest of its first pass through the check alone.
     - * ``non_canonical``, ``non_canonical_spread`` (resident jobs)
       * ``fs_non_canonical`` (a later tile holds the lower index, and the
         last index)
   * - R9
     - An inverse coset 2^20-point job needed about 8,192 twiddle products
       per 6,656-cycle batch.
     - missed target
     - The coset factor is folded into the inter-pass factor and a column
       table.
     - ``make test-long-2p20-coset-perf`` (a 2^20-point inverse coset job,
       98.7% lane utilization, in the README)
   * - R10
     - A lone 2^12-point job takes well over 7,000 cycles, because its data
       crosses the bus twice.
     - target reading
     - The target is read as the period of back-to-back jobs. The single-job
       latency is reported beside it.
     - ``perf_l4_o12`` (13,294 to 13,365 cycles for a lone job over 26
       memory stall seeds, listed in the known issues)
   * - R11
     - The full-width multiplier is far above the 40,000 cells that one
       layout run takes.
     - release gate
     - Layout takes every unit but the scratchpad as a block of its own,
       the twiddle unit at one lane and 2^8-entry buffers, and the top
       level at one lane, 2^10-entry buffers and a 64-bit field. The full
       design goes through synthesis and timing.
     - ``make synth`` and ``make pnr`` (every block routes with no router
       violation and no negative setup or hold slack at either corner, and
       every routed netlist is proved equal to its RTL)
   * - R12
     - A four-step tile with 64-byte aligned addresses could cross a 4 KiB
       boundary.
     - protocol violation, minor
     - Four-step jobs need 256-byte alignment, and every burst is split at
       4 KiB.
     - * ``fs_bad_desc`` (64-byte aligned four-step jobs are bad
         descriptors)
       * ``make test-dma`` (tile bursts and the 4 KiB rule)
       * the memory model's 4 KiB assertion in every case
   * - R13
     - A 2^24-point job is about 60 million cycles.
     - test cost
     - The 2^24-point jobs run as long simulation targets outside CI. The
       same three-pass sequencing runs in CI on small scratchpads.
     - * ``make test-long-2p24``, ``make test-long-2p24-w64`` (the README
         gives how far each has run)
       * ``fs_o4_w16_l1``, ``fs_o5_w32_l2``, ``fs_o6_w16_l4``,
         ``fs_o8_w32_l1`` (three-pass jobs)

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
     - A bit-reversal pass exchanges square groups of whole tiles through
       the scratchpad, after the last pass of a forward job and before the
       first pass of an inverse job, with smaller groups below
       ``LOG_ONCHIP`` 7.
     - ``fs_l0_*``, ``fs_rt_*``, ``fs_sweep_*`` (every ``LOG_ONCHIP`` from 4
       to 12), ``fse_l0_*``, ``make test-reversal``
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
       buffers between plain jobs), the sequencer ownership proof
       ``seq.owners`` (``make formal-long``), and the exact sequence, a
       four-chunk pointwise job followed at once by a resident coset job, in
       ``pw_s3_w256_o12_l4`` (2^14 points) and ``pw_s3_w16_o6_l4``
   * - S4
     - The coset column table of a 2^21-point job did not fit beside the
       2^12-point stage tables.
     - wrong result
     - Tables are built per pass, and the pass that applies the column
       coset factors holds only its own stage tables and the coset table.
     - ``make test-long-2p21-coset`` (a 2^21-point inverse coset job at
       ``LOG_ONCHIP`` 12), ``fs_coset_*`` at two-pass and three-pass sizes
   * - S5
     - A large job whose destination started 1,024 bytes after its source
       read its own results and reported done.
     - wrong result
     - A job above 2^LOG_ONCHIP elements whose source partly overlaps its
       destination is a bad descriptor.
     - ``fs_bad_desc``, ``pw_overlap_w32_o5_l2`` (partial overlaps of
       the source or second source of four-step and multi-chunk pointwise
       jobs are bad descriptors with the destination untouched, and equal
       start addresses run in place)
   * - S6
     - Of two N=2 jobs to one destination, the write of the later job could
       land first.
     - wrong result
     - A job whose destination overlaps an earlier job's destination writes
       nothing until that job's writes are acknowledged. The write DMA
       takes a new store before the responses of the previous one are in,
       so this check is the only guard. Within a four-step job a pass
       starts only when every write of the previous pass has its response.
     - ``mixed_stream``, ``same_dst_order``, ``same_dst_order_wreorder``,
       ``dst_overtake_wreorder`` (the earlier job's writes answered late and
       the write order checked at the ports, which a copy without the wait
       fails, directed row ``d1``), and for the passes of one job
       ``fs_full_2p13``, ``fs_o6_w16_l4`` and ``fs_ordering``

Third review
------------

The third review covered the four-step path (pass plan, tile geometry,
factor formula and interlocks). Its model of the tile mapping, the factor
tables and the ladder for two- and three-pass jobs from LOG_ONCHIP 4 to 12
found the index algebra sound, with forward results at rev(k), exact round
trips and N^-1 applied once.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 30 26

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - T1
     - A 2^13-point forward job with a non-canonical element in its second
       batch, or with a root whose half power is 1, left the factor stream
       open, and the next job's table request waited forever.
     - hang
     - The sequencer cancels the stream on every end other than done, and
       the twiddle unit starts no stream after a failed root check.
     - * ``fs_non_canonical``, ``fs_bad_root`` (each followed by jobs that
         complete)
       * ``make test-twiddle`` (a stream request with a bad root)
   * - T2
     - A read error on the first source burst of a job with a bad root
       returned before the root check and was reported as an AXI error.
     - wrong status
     - The job ends only after the first pass's root check has reported,
       and the outcome then follows the outcome priority of the interface
       specification (section Job outcomes).
     - ``fs_bad_root`` (bad root over a non-canonical source),
       ``fs_bad_root_read_error`` (bad root and a read error on the first
       source burst)
   * - T3
     - After a non-canonical element in the first batch the source loads
       waited for stores that were never issued, or a load could overwrite
       a buffer whose compute was still running.
     - hang, data corruption
     - After a non-canonical element a buffer is free once its own load,
       compute and store reads are over, without waiting for a store.
     - ``fs_non_canonical`` (offending elements in the first and in later
       batches at two- and three-pass sizes)
   * - T4
     - A cancel raised while the address generator waited for factors of
       an issued compute left that compute, and the drain, waiting forever.
     - hang
     - The stream is cancelled only after every issued compute has ended.
     - * ``fse_column_error_w32``, ``fse_row_error_w16``,
         ``fse_abort_passes_w16``
       * assertion ``a_cancel_after_compute``
   * - T5
     - The factor table of a column batch takes longer than the batch's
       stages with four lanes below LOG_ONCHIP 12 (2,148 against 2,048
       cycles at LOG_ONCHIP 11).
     - missed throughput, no target
     - None. The utilization target is set at LOG_ONCHIP 12, where a table
       takes 4,269 cycles against 4,608. Smaller builds run with the lanes
       waiting for factors, which the README lists.
     - ``make test-twiddle`` (cycles per table)
   * - T6
     - Counting butterflies only, a 2^20-point forward job can reach at most
       about 90.6%, and falls below 85% if every stage boundary costs more
       than about 35 idle cycles.
     - target risk
     - The address generator runs stage boundaries without bubbles where no
       result is in flight.
     - ``make test-agen`` (5 cycles over the ideal schedule),
       ``fs_perf_2p20`` and ``make test-long-2p20-w256`` (utilization)
   * - T7
     - A cancelled table build that still reported done could leave a stale
       root-check result for the next job.
     - wrong status
     - A cancelled build reports no done.
     - ``make test-twiddle`` (cancels during the build, then a normal
       request)

RTL findings
------------

A1 was found by cases with two failing bursts, A2 by synthesis and the
equivalence check of the reduced top level, A3 by comparing the
specification, the register header, the CSR block and the model field by
field, and A4 and A5 by top-level cases with a failing status write
behind an in-place job and with the queue disabled while a descriptor
fetch waited for the read address channel.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 30 26

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - A1
     - Two bursts of one job fail, for example a read of one column batch
       and a write of the batch before it, or two reads whose responses
       return out of order. The job reported the error of the transfer
       that completed first, which need not hold the error response that
       arrived first.
     - wrong status
     - The first error response of each job is chosen as it arrives, by a
       per-slot bit in the sequencer that both DMAs consult two cycles
       after the response is taken at the port. The chosen transfer's done
       carries a mark, and every controller keeps the marked error.
     - * ``fse_two_err_col_reads``, ``fse_two_err_col_read_write``,
         ``fse_two_err_row_reads``, ``fse_two_err_row_read_write``,
         ``two_err_reads``, ``two_err_pointwise``, ``two_err_read_write``
       * ``make test-reversal`` (a failing read and a failing write)
       * ``make test-dma`` (mark on every failing transfer)
       * assertions ``error_before_done`` and ``a_one_first``
   * - A2
     - In a one-lane build the address generator selects a lane's twiddle
       with a one-bit source field, and synthesis found that the field
       could index past the only twiddle port. No job sets that bit, but
       the RTL simulated an unknown value there and the netlist was free to
       take any, so the equivalence check of the reduced top level had to
       take the unknown value as don't care.
     - latent, minor
     - The source field is masked to the lanes that exist.
     - Every one-lane case (``sweep_w16_o6_l1``,
       ``macros_resident_w64_o10_l1``), ``make gls-synth``, and
       ``make gls`` and ``make equiv`` on the routed netlist of the reduced
       top level.
   * - A3
     - After a queue error, software writes ``CTRL`` with ENABLE and ABORT
       both set. The specification did not say whether
       ``STATUS.QUEUE_ERROR`` is cleared. The CSR block clears it and the
       model kept it, so a case reading ``STATUS`` would fail on a correct
       block.
     - specification gap, minor
     - The specification now says that such a write leaves ENABLE at 0 and
       clears ``STATUS.QUEUE_ERROR``, as the CSR block does, and the model
       follows it.
     - ``queue_error_abort_enable``, ``ctrl_abort_with_enable_w16``
   * - A4
     - The status write of job k fails while job k+2, a resident transform
       in place, has written its result. The later jobs were finished
       without a status, and after ``CTRL.ENABLE`` was set again the queue
       fetched from ``RING_TAIL`` and ran them again, so job k+2 wrote the
       transform of its own output and reported DONE.
     - wrong result
     - Every job keeps its outcome after a failed status write. The kept
       status words are written in ring order once ``CTRL.ENABLE`` has been
       cleared and set again, and the next fetch follows the last of them.
       No job runs twice.
     - ``queue_status_kept_w16``, ``queue_status_error``, the command
       queue proof (``make formal``)
   * - A5
     - A descriptor fetch decided while ``CTRL.ENABLE`` was 1 waited behind
       a data read held by AR ready, and went out after software had
       cleared ``CTRL.ENABLE`` or written ``CTRL.ABORT``. The job then ran,
       or ended ABORTED although it had only been queued.
     - wrong status
     - The fetch is offered only while the queue is enabled and is
       withdrawn when the enable falls before the read DMA takes it. No
       fetch starts later than the cycle after the APB access.
     - ``queue_disable_fetch_w16``, the command queue proof
       (``make formal``)

MSM engine review
-----------------

The MSM engine's plan had one review of its own, against the requirements
and the plan. Names in the last column are top-level cases in
``dv/msm/tests/cases`` unless a make target or an assertion is named, and
they run under ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 30 26

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - M1
     - With M = 8, S = 2 and one point in every bucket, the second-level
       walk added U for every segment, giving V = 2 R_1 + R_0 = 12P and a
       window result of 68P instead of 36P, in every job.
     - wrong result, critical
     - V accumulates U only for segments S-1 down to 1, and with S = 1 V
       stays the identity.
     - * ``make test-msm-reduce-c4k2s2one`` (the example above),
         ``test-msm-reduce-c5k1s1`` (S = 1) and the other reducer builds
       * every top-level job that ends with DONE
   * - M2
     - A chain's next R addition returned and overwrote R before the T
       addition that reads the current R had issued, so T counted one
       bucket twice and another never.
     - wrong result
     - A chain issues its next R addition only after the T addition that
       reads the current R has issued, and the U, V chain likewise.
     - * ``make test-msm-reduce-c6k2s8t`` and ``test-msm-reduce-c10k4s16rt``
         (T additions first), ``test-msm-reduce-c6k2s8f`` and
         ``test-msm-reduce-c10k4s16f`` (the lowest chain first)
       * the reducer's assertion that no addition reads a state with an
         addition pending on it
       * the reducer proofs of ``make formal`` (R before T on every chain,
         U before V, no read of a state with an addition pending), at four
         builds. In the runs of the two fixed-order benches the lowest chain
         was never below the round-robin turn while the turn's chain
         requested, so those benches order the additions as the round robin
         does.
   * - M3
     - Scalars at a 32-byte aligned base span one beat more than a chunk's
       burst, so a chunk missed its last scalar and every beat's halves
       were swapped. An odd N missed its last scalar likewise.
     - wrong result or hang
     - The scalar base must be 64-byte aligned, else the descriptor is bad.
       For odd N the upper half of the last scalar beat is read and
       ignored.
     - ``bad_desc_scalars_32``, ``n1``, ``n15``, ``n17_odd``
   * - M4
     - With ``WINDOW_BITS`` 4 (M = 8) and ``REDUCE_SEGMENTS`` 16, the
       segment length was 0 and every window result was the identity.
     - wrong result
     - Elaboration stops when S exceeds M.
     - ``make test-msm-reduce-segments-check`` (the reducer alone) and
       ``make test-msm-segments-check`` (the top level), each expecting the
       elaboration error
   * - M5
     - A cycle that pushed a colliding item into the retry queue issued
       nothing, which cost about 5% of the accumulation cycles.
     - budget
     - The push happens in the same cycle as an issue from the retry head.
     - ``make test-msm-sched-c10k4`` and the other scheduler builds (a push
       beside a retry issue, hot buckets, a full queue)
   * - M6
     - The middle step of the adder had about eight dependent 384-bit
       carry chains, and reducing the b3 products by serial conditional
       subtracts put the adder latency at 110 to 120 cycles.
     - budget
     - The b3 products are reduced with a quotient estimated from their
       top bits and one correction, within an adder latency of at most 120
       cycles.
     - ``make test-msm-padd`` (latency and results at 64 and 384 bits),
       ``make synth-msm-padd``
   * - M7
     - An error response on the result write, or an abort after the
       result's AW, left the result partly written while the plan called it
       untouched.
     - wrong documentation
     - The specification calls the result undefined after an error on its
       own write or an abort after that write starts.
     - ``write_error_result``, ``abort_result_write``
   * - M8
     - A 64-byte aligned result at an address ending in 0xFC0 crossed
       4 KiB in its three-beat burst.
     - protocol violation
     - The result base must be 256-byte aligned, else the descriptor is
       bad.
     - ``bad_desc_result_fc0``, and the memory model's 4 KiB check on
       every burst of every case
   * - M9
     - The loader budget counted 128 kbit for 320 beats and dropped the
       reserved bits and the infinity flag that the checks need, and a
       narrow build with a small scalar modulus changes the window count,
       so it cannot measure the utilization target.
     - budget, minor
     - The loader checks every item as its beats arrive and keeps only
       what release needs. The utilization target is measured at
       ``FIELD_W`` 64 with ``SCALAR_MODULUS`` r and the default windows.
     - ``noncanon_*`` cases, ``make test-msm-stream`` (the DMA and
       loader), ``make test-msm-perf-2p16``

MSM engine RTL findings
-----------------------

The rows below are faults of the MSM engine's RTL found after its review
by the top-level cases and the performance runs. Each is fixed in the RTL
of this revision. Synthesis of the top level, the coverage runs and the
proofs of the scheduler, reducer and loader found no fault in the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 30 26

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - B1
     - A clean job after a NON_CANONICAL job reported that job's offender
       (status 0x3 with the earlier job's ``ERR_INDEX``) and wrote no
       result, because the controller took the loader's flag in the cycle
       that started the pass.
     - wrong status
     - The controller takes the loader's offender only while a pass
       accumulates.
     - ``noncanon_then_clean`` and the other ``noncanon_*`` cases
   * - B2
     - ``o_axi_rready``, ``o_axi_bready`` and ``o_axi_wvalid`` were high
       in the first cycle of reset from a random start state.
     - protocol violation
     - The valid and ready outputs are gated with the reset input, so
       they are low from the first cycle of reset.
     - ``reset_first_cycles``, ``reset_mid_job``
   * - B3
     - On an abort the loader withdrew an item it was offering to the
       recoder.
     - protocol violation
     - An offered item stays until taken or until the pass ends.
     - ``noncanon_last_chunk``, with the recoder's input-stability
       assertion
   * - B4
     - The retry queue waited on its head, so the 29 buckets of the top
       window filled it and the last pass issued in about 25% of its
       cycles (adder utilization 64.9% at N = 4,096).
     - missed throughput
     - A blocked head rotates to the tail whenever the queue's push port is
       free.
     - ``make test-msm-perf-4096`` (69.1%), ``make test-msm-perf-2p16``
       (85.9%, target 85%)
