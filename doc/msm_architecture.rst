Bandoneon MSM engine architecture
=================================

The MSM engine (``bnt_msm_top``) computes a multi-scalar multiplication
with Pippenger's bucket method around one fully pipelined complete point
adder. A job runs its passes in order. Each pass streams every scalar and
point through the loader and the recoder, and the scheduler issues one
bucket accumulation per nonzero digit into the adder, keeping at most one
addition in flight per bucket. When the pass has drained, the reducer
turns its windows' buckets into window results. After the last pass the
reducer combines the window results by Horner's rule and the controller
writes the result and then the status. The engine shares the Montgomery
multiplier, the RAM wrapper, the FIFO and the bus models with the NTT
engine. What is seen at the ports is specified in the MSM engine interface
specification.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - ``bnt_msm_pkg``
     - widths, curve constants, descriptor, status, tag and request types
   * - ``bnt_msm_csr``
     - APB slave, ring registers, interrupt, performance and stall counters
   * - ``bnt_msm_queue``
     - descriptor fetch and checks, one job at a time, status write, ring
       tail
   * - ``bnt_msm_ctrl``
     - passes, drain, reduction, combination, result write, errors and
       abort
   * - ``bnt_msm_dma``
     - AXI master: chunk reads on a pool of 31 read IDs, descriptor
       fetches, result and status writes
   * - ``bnt_msm_loader``
     - eight chunk slots filled out of order, canonical checks, release in
       index order
   * - ``bnt_msm_recoder``
     - signed digits of the pass's windows, one accumulation item a cycle
   * - ``bnt_msm_sched``
     - busy bitmap, retry queue, issue into the adder, bucket write-back
   * - ``bnt_msm_buckets``
     - bucket RAM of K x M points with its empty bitmap
   * - ``bnt_msm_reduce``
     - segmented running sums, window RAM, combination by doubling
   * - ``bnt_msm_padd``
     - complete projective point adder, one addition a cycle
   * - ``bnt_mont_mul``
     - Montgomery multiplier of the NTT engine at ``FIELD_W`` up to 384

Points inside the engine are packed as ``{Z, Y, X}`` in 3 x ``FIELD_W``
bits with X in the low bits, every coordinate canonical and in Montgomery
form. An affine input point enters the adder with Z = R mod q, and the
identity is (0, R mod q, 0). Fixed latencies are package constants:
``MSM_MUL_LATENCY`` (40), ``PADD_LATENCY`` (at most 120) and
``BUCKET_RD_LATENCY`` (2). Narrow builds pad to the same latencies, so a
build of ``FIELD_W`` 64 runs cycle for cycle like the full one.

Unit interfaces
---------------

Each stream is a valid and ready pair unless the table says otherwise.
Widths in terms of ``FIELD_W`` (F) and ``WINDOW_BITS`` (c) follow the
parameters of the unit. A bucket address is ``{window in pass, bucket}``,
with the window in ``PASS_WINDOW_W`` (2) bits and the bucket j - 1 in
c - 1 bits.

Point adder
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``i_valid``
     - 1
     - an addition enters, in any cycle
   * - ``i_p1``, ``i_p2``
     - 3F
     - the two operands, projective
   * - ``i_tag``
     - ``padd_tag_t``
     - passed through unchanged
   * - ``o_valid``, ``o_sum``, ``o_tag``
     - 1, 3F, ``padd_tag_t``
     - the sum, exactly ``PADD_LATENCY`` cycles after the addition entered

The adder has no ready. The top level feeds it from the scheduler while a
pass accumulates and from the reducer otherwise, and hands every sum to
both, each taking the sums whose tag kind is its own (``PADD_ACCUMULATE``
for the scheduler, ``PADD_REDUCE`` and ``PADD_COMBINE`` for the reducer).

Bucket RAM
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``i_clear``
     - 1
     - marks every bucket empty in one cycle, writes no RAM
   * - ``i_rd_valid``, ``i_rd_addr``
     - 1, bucket address
     - read request, no ready
   * - ``o_rd_valid``, ``o_rd_point``
     - 1, 3F
     - ``BUCKET_RD_LATENCY`` cycles later, the bucket, or the identity for
       an empty bucket
   * - ``i_wr_valid``, ``i_wr_addr``, ``i_wr_point``
     - 1, bucket address, 3F
     - write, no ready, marks the bucket not empty

A read and a write of one address in the same cycle is a fault caught by
an assertion. The top level gives the read port to the scheduler while a
pass accumulates and to the reducer otherwise.

Loader and recoder
~~~~~~~~~~~~~~~~~~

The loader takes ``i_start`` with the job's N, ``POINTS`` and ``SCALARS``
once per pass. It requests chunks from the DMA as ``chunk_req_t`` (one
request for the scalars and one for the points of a chunk, slot = chunk
mod 8) and receives every returned beat as ``chunk_beat_t``, placed by its
slot, kind and beat offset from the start of the request, with no ready.
It releases items in index order, at most one a cycle, as ``o_index``,
``o_x``, ``o_y`` (F each), ``o_inf`` and ``o_scalar`` (256). At the first
non-canonical item it releases nothing more and raises ``o_bad_valid``
with ``o_bad_index``, ``o_bad_point`` and ``o_bad_scalar``. ``o_done`` is
high once all N items of the pass are released. ``i_abort`` stops new
requests, and ``o_idle`` is high when no request is outstanding and no
item is held.

The recoder takes the loader's items and ``i_pass``, and gives one
accumulation item a cycle for each nonzero digit of the pass's windows of
a point not at infinity: ``o_x``, ``o_y``, ``o_window`` (window in pass),
``o_bucket`` (|d| - 1) and ``o_negative``. ``o_idle`` is high when it
holds nothing.

Scheduler
~~~~~~~~~

The scheduler takes the recoder's items, reads the bucket, and issues the
addition of the bucket and (x, y or q - y, R mod q) with tag
``{PADD_ACCUMULATE, bucket address}``. It writes each accumulation sum
back through the bucket RAM's write port and clears the bucket's busy bit
in the cycle after the write. ``o_idle`` is high when the retry queue is
empty, no accumulation is in flight and no item is held. ``o_issue`` and
``o_retry`` mark an accumulation issued and an item pushed into the retry
queue in that cycle, for the performance counters.

Reducer
~~~~~~~

``i_reduce_start`` with ``i_pass`` reduces the pass's windows into the
window RAM, and ``o_reduce_done`` pulses when the last window result is
written. ``i_combine_start`` combines the W window results, and
``o_combine_done`` pulses with ``o_result`` (3F). ``i_abort`` stops new
additions, and ``o_idle`` is high when none is in flight. The reducer
reads buckets through the bucket RAM's read port and issues additions
with tag kinds ``PADD_REDUCE`` and ``PADD_COMBINE``.

DMA
~~~

.. list-table::
   :header-rows: 1

   * - Client
     - Ports
   * - descriptor fetch
     - ``i_desc_valid``, ``o_desc_ready``, ``i_desc_addr``; one beat on
       ARID 31 returns as ``o_desc_rvalid``, ``o_desc_data``,
       ``o_desc_resp``
   * - chunk reads
     - ``i_chunk_valid``, ``o_chunk_ready``, ``i_chunk`` (``chunk_req_t``);
       beats as ``o_beat_valid``, ``o_beat`` (``chunk_beat_t``)
   * - result write
     - ``i_result_valid``, ``o_result_ready``, ``i_result_addr``,
       ``i_result`` (3F); ``o_result_done`` with ``o_result_resp`` when the
       B response arrives
   * - status write
     - ``i_status_valid``, ``o_status_ready``, ``i_status_addr``,
       ``i_status_data`` (512, from ``msm_status_beat``);
       ``o_status_done`` with ``o_status_resp``
   * - errors and drain
     - ``o_error_valid`` with ``o_error`` (``axi_error_t``) for every error
       response of a chunk read; ``o_reads_idle`` when no chunk read is
       outstanding; ``o_writes_idle`` when no write is outstanding

The DMA splits chunk requests at 4 KiB, takes read IDs 0 to 30 from a
free pool, returns beats as they arrive (out of order across IDs,
interleaved), and never holds ``o_axi_rready`` low because the loader has
room reserved for every requested beat.

Controller
~~~~~~~~~~

The controller takes a job from the queue as ``msm_job_t`` and returns its
``msm_status_t``. For each pass it clears the bucket RAM's empty bitmap,
starts the loader and sets ``i_pass`` of the recoder, waits for the
loader's ``o_done`` and for the recoder and scheduler to be idle, then
starts the reducer on the pass. After the last pass it starts the
combination, writes the result through the DMA and reports DONE once the
result write has its B response. On a non-canonical item, an error
response or an abort it stops the loader and the reducer, waits until the
DMA, loader, recoder, scheduler and reducer are idle and the adder has
drained, and reports the outcome.
