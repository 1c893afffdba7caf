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
     - descriptor fetch and checks, one job at a time, status write and
       its repeat after a queue error, ring tail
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
     - chain and window RAMs, operand select, combination result
   * - ``bnt_msm_reduce_chains``
     - choice of one addition a cycle, identity flags, combination by
       doubling
   * - ``bnt_msm_reduce_first``
     - first-level chains of running sums, R and T steps in round-robin
       order
   * - ``bnt_msm_reduce_second``
     - second level of each window: U, V, sum of T, doublings and window
       result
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
``o_bucket`` (the magnitude of the digit less one) and ``o_negative``. ``o_idle`` is high when it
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

Queue
~~~~~

The queue steps through fetch, descriptor, check, start, run, status and
status wait, one job at a time. It decides a fetch in the idle state and
offers it to the DMA in the next cycle. The offer is gated by
``i_enable``, and a fetch not taken when the enable is low is dropped and
the queue returns to idle, so the descriptor stays queued. The DMA takes
the offer at once, because no data read is left in its AR register when a
job has ended. ``o_busy`` is high from the cycle after the DMA takes the
fetch.

A status write with an error response returns the queue from status wait
to status and keeps the word. The CSR block clears the enable on the queue
error, and the queue offers the same word again once software has set it,
without fetching the descriptor again.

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

Point adder design
------------------

The adder (``bnt_msm_padd``) holds twelve ``bnt_mont_mul`` instances in two
levels of six and one ``bnt_msm_padd_steps``, which contains the rest: the
operand registers, the pre-adds, the middle step, the post step and the
valid and tag pipelines. It computes the complete addition for a = 0 of
Renes, Costello and Batina (Complete addition formulas for prime order
elliptic curves, Algorithm 7) with b3 = 3 ``CURVE_B``, so it returns the
same projective representative as that algorithm. Every value that passes
between steps is canonical.

Linear steps
~~~~~~~~~~~~

Every addition, subtraction and b3 product is one ``bnt_msm_padd_linear``,
which computes v mod q for v = c_a a + c_b b + c_c c + k q with canonical
a, b and c, small signed coefficients and an offset k that keeps v
positive. With P the sum of the positive coefficients, v lies below
B q, where B = k + P. The terms and the constant are compressed into two
carry-save rows modulo 2^``FIELD_W``, a negative term entering as its
inverted rows with one added to the constant for each.

When B is above 2 the quotient is estimated from the terms' bits above a
shift s, the largest for which (sum of |c| + 2) x 2^s is at most q. A
table of ceil(j q / 2^s) gives the largest quotient j that the estimate
proves, and a second table of -j q mod 2^``FIELD_W`` adds -j q and
-(j + 1) q to the rows. The first candidate is then in [0, 2q), and the
second, one q lower, is taken when its sign bit is clear. When B is 2 the
quotient is 0 and the estimate stage is left out. Both candidates are
added in six chunks (64 bits at 384) with a carry in of 0 and of 1, and
the next stage resolves the chunk carries and picks the candidate, so no
stage holds a carry chain longer than one chunk.

.. list-table::
   :header-rows: 1

   * - Step
     - Value
     - B at b = 4
     - Cycles
   * - pre-add
     - X1 + Y1, X2 + Y2, Y1 + Z1, Y2 + Z2, X1 + Z1, X2 + Z2
     - 2
     - 2
   * - middle
     - t3 - t0 - t1 + 2q, t4 - t1 - t2 + 2q, 3 t0
     - 3
     - 4
   * - middle
     - t1 + b3 t2, t1 - b3 t2 + b3 q
     - 13
     - 4
   * - middle
     - b3 (t5 - t0 - t2 + 2q)
     - 36
     - 4
   * - post
     - t3t1 - t4y + q, t1z + yx, zt4 + xt3
     - 2
     - 2

Pipeline
~~~~~~~~

Cycle 0 is the cycle in which ``i_valid`` is high. The first three
products (X1X2, Y1Y2, Z1Z2) take their operands from a two-cycle delay of
the operand registers, so all six products of a level start together.

.. list-table::
   :header-rows: 1

   * - Cycles
     - Stage
   * - 1
     - operand registers
   * - 2
     - pre-adds: carry-save rows and chunk sums
   * - 3
     - pre-adds: chunk carries and choice, first-level operands registered
   * - 4 to 43
     - first-level products t0 to t5 (``MSM_MUL_LATENCY``)
   * - 44
     - middle step: carry-save rows and quotient estimates
   * - 45
     - middle step: quotients from the threshold tables, candidate rows
   * - 46
     - middle step: chunk sums
   * - 47
     - middle step: chunk carries and choice, second-level operands
       registered
   * - 48 to 87
     - second-level products
   * - 88
     - post step: carry-save rows and chunk sums
   * - 89
     - post step: chunk carries and choice, ``o_sum`` registered

``PADD_LATENCY`` is 89. The stages of ``bnt_msm_padd_steps`` do not depend
on ``FIELD_W`` and the multipliers pad to ``MSM_MUL_LATENCY``, so the
latency is the same at every width. A ``PADD_LATENCY`` above the adder's
own 89 cycles is filled by a delay on the sum. In ``bnt_msm_padd_steps``
the valid pipeline is the only reset state, and the data and tag
registers have no reset.

Assertions check that every addition leaves exactly ``PADD_LATENCY``
cycles after it entered and that no other sum leaves, that the
coordinates of every sum and of every operand into either level are
canonical, and that the input coordinates are canonical.

Results
~~~~~~~

The unit benches compare every sum projectively (all 2 x 2 minors of the
two triples vanish and neither is zero) with the reference model, and at
384 bits a quarter of the pairs with py_ecc's BLS12-381 G1 arithmetic.
The pairs are random points, P + P with the same and with a scaled
representative, P + (-P), P + O, O + P and O + O (O also scaled), points
with Z other than one from earlier sums and from scaling, issued in runs
every cycle, with short gaps and with gaps that drain the adder. Each
bench ends with a reset while sums leave and more are in flight, followed
by an addition in the first cycle out of reset.

.. list-table::
   :header-rows: 1

   * - Target
     - Build
     - Result
   * - ``make test-msm-padd-64``
     - 64 bits, test curve (q = 0x3fffffffffffffc7, b = 2)
     - 2,000 pairs, every sum correct
   * - ``make test-msm-padd-384``
     - 384 bits, BLS12-381
     - 300 pairs, 75 of them against py_ecc, every sum correct
   * - ``make test-msm-padd-64b16``
     - 64 bits, q = 0x3fffffffffffffc7, b = 16 (y below 144 q)
     - 1,000 pairs, every sum correct
   * - ``make test-msm-padd-61b15``
     - 64 bits, q = 2^61 - 1, b = 15 (b3 = 45, four rows a term)
     - 1,000 pairs, every sum correct
   * - ``make test-msm-padd-verilator``
     - the 64-bit bench in Verilator, from unknown initial values
     - 2,000 pairs, every sum correct, about 27 minutes of build
   * - ``make synth-msm-padd``
     - ``bnt_msm_padd_steps`` at 384 bits, 320 MHz, ASAP7 slow corner
     - worst setup slack 28 ps, 227,072 cells (47,576 registers), area
       32,091 um^2

Synthesis takes the adder without its twelve multipliers, which come to
millions of cells at 384 bits. The multiplier is synthesized alone by its
own target.

Bucket RAM and scheduler design
-------------------------------

Bucket storage
~~~~~~~~~~~~~~

The bucket RAM holds K x M points of 3 x ``FIELD_W`` bits in one
``bnt_ram_1r1w``, addressed by the bucket address, so window k occupies
addresses k M to k M + M - 1. The RAM's registered read is followed by one
output register, which gives ``BUCKET_RD_LATENCY`` (2). The empty bitmap of
K x M flops is set by ``i_clear`` and by reset, and a write clears the bit
of its bucket. The bit is sampled with the read, and the output register
takes the identity (0, R mod q, 0) in place of the RAM data of an empty
bucket, so no bucket is ever initialized in the RAM.

Issue pipeline
~~~~~~~~~~~~~~

Items from the recoder enter a two-entry FIFO whose ready is a register.
Each cycle the scheduler decides on at most one accumulation. The bucket
address of the decision is registered and reads the bucket RAM in the next
cycle. Over the two cycles of the read, the point's y is replaced by
q - y for a negative digit, with the subtraction split into two halves of
``FIELD_W`` / 2 bits. The addition enters the adder three cycles after the
decision, with the bucket as ``i_p1`` and (x, y or q - y, R mod q) as
``i_p2``. A sum of kind ``PADD_ACCUMULATE`` is written to the bucket RAM in
the cycle it leaves the adder, and the busy bit of its bucket is cleared at
the same clock edge. The next decision on that bucket can come in the
following cycle, so accumulations into one bucket are ``PADD_LATENCY`` + 4
cycles apart (93 cycles with ``PADD_LATENCY`` 89, measured by
``make test-msm-sched-c10k4``).

Decision
~~~~~~~~

The busy bitmap has K x M flops. A bucket is busy from the decision that
issues into it until the write of its sum. Each cycle:

#. The head of the retry queue issues if its bucket is free.
#. Otherwise the stream item issues if its bucket is free.
#. A stream item whose bucket is busy is pushed into the retry queue and
   the stream advances. This happens in the same cycle as a retry-head
   issue, which frees a queue entry, or when the queue is not full.
#. With the queue full and both the head and the stream item blocked, the
   stream stalls.
#. A blocked head is moved to the tail in every cycle in which no stream
   item is pushed, so the entries behind it are tried in turn. Because the
   top window of a 255-bit scalar at c = 10 has only 29 buckets, a queue
   that waited on its head filled with that window's entries and held the
   last pass to about a quarter of an addition a cycle.

A stream item whose bucket is free waits while the retry head issues,
because only one accumulation can enter the adder in a cycle. Note that
such an item can find its bucket busy in the next cycle when the head went
to the same bucket, and it is pushed then.

Retry queue
~~~~~~~~~~~

The queue holds ``QUEUE_DEPTH`` entries (``RETRY_DEPTH``, 32, by default,
2 to 64 allowed, the short queues for the proofs). The order of the entries is kept in a ``bnt_fifo`` of
slot number, window, bucket and sign, so the head's bucket address is
available for the busy lookup in the decision cycle. The points (x and y)
sit in a slot RAM of ``QUEUE_DEPTH`` + 1 entries behind the RAM wrapper. A
free-slot bitmap gives the lowest free slot to a push. The extra slot is
needed because a push and a head issue can meet in one cycle with the
queue full, and the push must not write the slot that the head is read
from. A rotation moves only the queue entry and keeps its slot.

``o_idle`` is high when the input FIFO and the retry queue are empty and
no accumulation is in flight (a counter from decision to write-back).
``o_issue`` marks a decision and ``o_retry`` a push from the stream.

Scheduler assertions
~~~~~~~~~~~~~~~~~~~~

The scheduler checks at its ports that at most one accumulation per bucket
is in flight between the adder's input and the write-back, that no bucket
is read in the cycle of its write, and that every accumulation sum returns
exactly ``PADD_LATENCY`` cycles after its issue with its own tag. It counts
the items taken, the additions issued and the sums written, and requires
the three to be equal whenever it reports idle. The retry queue must never
overflow or underflow, and a push must always find a free slot.

Reducer design
--------------

Chain RAMs
~~~~~~~~~~

Every value of a reduction lives in one of three chain RAMs of 3 x
``FIELD_W`` bits behind the RAM wrapper, which keeps an array of up to
4,096 bits in flops and maps a larger one to the register-file macros.
Each addition reads at most one entry of each RAM, so a single read port
per RAM serves one addition a cycle.

.. list-table::
   :header-rows: 1

   * - RAM
     - Entries
     - Contents
   * - A
     - K S + K
     - R_s of chain k S + s, then V of each window; the combination keeps
       its running sum in entry 0
   * - B
     - K S
     - T_s of chain k S + s
   * - C
     - 2 K
     - U of window k in entry 2k, the sum of T in entry 2k + 1
   * - window
     - W
     - W_w at the global window index w

An identity flag per entry of A, B and C, set by ``i_reduce_start`` and
cleared by the first write, makes an entry read as the identity until it
has been written.

Additions
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Addition
     - First operand
     - Second operand
     - Sum to
   * - R step of chain (k, s)
     - A: R_s
     - bucket (k, j - 1)
     - A: R_s
   * - T step of chain (k, s)
     - B: T_s
     - A: R_s
     - B: T_s
   * - U step of window k, segment s
     - C: U
     - A: R_s
     - C: U
   * - V step of window k
     - A: V
     - C: U
     - A: V
   * - sum of T, segment s
     - C: sum of T
     - B: T_s
     - C: sum of T
   * - doubling
     - A: V
     - A: V
     - A: V
   * - window result
     - A: V
     - C: sum of T (B: T_0 when S = 1)
     - window RAM
   * - combination doubling
     - A: sum
     - A: sum
     - A: sum
   * - combination addition
     - A: sum
     - window RAM: W_w
     - A: sum

Reduction schedule
~~~~~~~~~~~~~~~~~~

A pass starts K S first-level chains, one per window and segment. Chain
(k, s) walks j from s L + L down to s L + 1 with an R step and then a T
step. When every chain of a window has finished, the window's second level
starts three chains of its own. The U, V chain walks s from S - 1 down to
1 with a U step and then a V step. The sum of T walks s from S - 1 down to
0 and runs beside it (with S = 1 it is left out and the window result
reads T_0). When the U, V chain has finished, V is doubled log2(L) times,
and no doubling is issued while V is still the identity, so S = 1 costs
none. The window result V + sum of T is written to the window RAM at the
global window pK + k. ``o_reduce_done`` pulses two cycles after the last
window result of the pass is written.

A chain issues its next R step only after the T step that reads the
current R_s has issued, because the returning R would otherwise overwrite
the value that T has not yet read. The U, V chain follows the same rule.
Every step waits for the sums it reads, so a chain has at most two
additions in flight.

Each cycle one addition is chosen. The second-level and combination steps
come first, lowest window first. Then come the R steps and then the T
steps of the first-level chains, each kind in round-robin order over the
chains. Taking R steps first interleaves the two kinds when the sums of a
round of R steps return in a burst, which keeps the adder full. Two
parameters change the order for the testbench only: ``PRIORITY_T_FIRST``
puts T steps (and V steps) ahead of R steps (and U steps), and
``PRIORITY_FIXED`` replaces the round-robin by a fixed order from the
lowest chain, which gives one chain every slot it can take. Both are 0 in
the engine.

The chosen addition is registered and reads the chain RAMs, the window RAM
and the bucket RAM in the next cycle. The operands are selected and
registered once the chain RAM data arrive, and the addition enters the
adder when the bucket data arrive, three cycles after the choice. A sum is
written to its entry in the cycle it leaves the adder, so dependent
additions are ``PADD_LATENCY`` + 4 cycles apart.

The first level has 2 K M additions, and with 2 K S chain steps in flight
at once against a period of ``PADD_LATENCY`` + 4 cycles the adder is busy
in every cycle at the defaults, so the first level takes about 2 K M
cycles. The second level takes about (S + log2(L) + 1)(``PADD_LATENCY`` +
4) cycles. The combination is a single chain of (W - 1)(c + 1) + 1
additions.

.. list-table::
   :header-rows: 1

   * - Figure, ``PADD_LATENCY`` 89, defaults with ``SCALAR_MODULUS`` r
     - Cycles
     - Make target
   * - pass of four windows (4,304 additions)
     - 6,309
     - ``test-msm-reduce-c10k4s16r``
   * - last pass, two windows (2,152 additions)
     - 5,225
     - ``test-msm-reduce-c10k4s16r``
   * - combination of 26 windows
     - 25,669
     - ``test-msm-reduce-c10k4s16r``
   * - pass of four windows with ``PRIORITY_T_FIRST``
     - 7,179
     - ``test-msm-reduce-c10k4s16rt``

These runs use the testbench's stand-in adder, which has the same latency
as the point adder.

Abort and checks
~~~~~~~~~~~~~~~~

``i_abort`` stops the choice of new additions at once. Sums still in
flight are written to their entries, and ``o_idle`` rises when the last of
them has returned. A reduction or combination may only start while
``o_idle`` is high. Elaboration stops with an error when
``REDUCE_SEGMENTS`` exceeds M or is not a power of 2 up to 32, or when
``WINDOW_BITS`` is outside 4 to 12. Assertions check that no addition
reads a chain RAM entry with an addition pending on it, that every sum
returns to an entry with one pending, that an R or T sum returns to a
chain with that step in flight, that each window result is written once a
pass, and that the bucket data arrive with the addition that asked for
them.

DMA, loader and recoder design
------------------------------

Read path
~~~~~~~~~

The DMA takes one chunk request at a time into a request register and
cuts it into bursts. A request has at most 32 beats, so it crosses at most
one 4 KiB boundary. The first burst runs to the request's end or to the
boundary, and the second starts at the next page, whose number is formed
when the request is accepted. Each burst is loaded into the AR register
together with the lowest free ID of a 31-bit free bitmap. The ID is
returned when the last beat of its burst has been registered, so an ID
never carries two bursts. A descriptor fetch goes out on ID 31 ahead of
waiting data bursts, and a busy flag allows one fetch at a time.

Each data ID keeps the slot, kind and start address of its burst and the
offset of its next beat within the request. The offset starts at the
burst's place in the request and counts up with every beat. R beats are
registered at the port and then placed by the state of their ID into a
second register, which drives ``o_beat``, so a beat reaches the loader two
cycles after its handshake. A descriptor beat leaves from the first
register. ``o_axi_rready`` is high from the second cycle after reset on,
because the loader keeps room for every beat it has requested. Every beat
with an error response raises ``o_error_valid`` with its burst's start
address, and the beat is still passed to the loader with its error bit
set.

Write path
~~~~~~~~~~

Writes go one at a time. A result is taken whole, beat 0 into the W
register and beats 1 and 2 into a holding register, and a status beat is
taken with ``MSM_STATUS_STRB``. AW and W are offered independently, with
write ID 0, and ``o_result_done`` or ``o_status_done`` pulses with the
response in the cycle after the B handshake. ``o_axi_bready`` is high
outside reset. A result is taken before a status offered in the same
cycle.

Loader storage and checks
~~~~~~~~~~~~~~~~~~~~~~~~~

The loader requests the scalars of chunk c and then its points, as soon as
slot c mod 8 is free. A chunk of n items (16, or fewer in the last chunk)
reads (n + 1) / 2 scalar beats and 2n point beats. Beats are written into
three RAMs as they arrive, keeping only the fields that are released:

.. list-table::
   :header-rows: 1

   * - RAM
     - Entries
     - Width
     - Written from
   * - x
     - 128, one per item of every slot
     - ``FIELD_W``
     - point beat 0
   * - y
     - 128
     - ``FIELD_W``
     - point beat 1
   * - scalars
     - 64, one per scalar beat of every slot
     - 512
     - scalar beat

At ``FIELD_W`` 384 this is 131 kbit. The checks run on the arriving beat in
two stages. The first compares the coordinate and both scalars with q and
r in limbs of 32 bits and reduces the reserved bits (all bits outside the
coordinate, and outside the infinity flag in beat 0) to one flag per limb.
The second combines the limbs and writes one set of flags per item, held
in flops: the infinity flag, x bad, y bad, y nonzero, scalar bad and an
error bit per beat. The point offends when x or y is bad or when the
infinity flag is set with a nonzero y (a nonzero x with the flag set makes
x bad). The upper half of the last scalar beat of an odd N gets a flag
like any other, but no item consults it. An arrival bit per beat is
set with the flags, so an item is released only after its checks are
done.

Release
~~~~~~~

The release counter names the next item. It issues when the item's three
arrival bits are set and the output queue has room, and reads the three
RAMs. The arrival bits of the item to be released are registered a cycle
ahead, those of the current item or, after an issue, of the next one, so
the 128-bit selects stay off the issue's fan-out. An item whose last check
completes in one cycle is therefore released two cycles later at the
earliest, and items that have all arrived still issue one a cycle. In the next cycle the item's flags decide:

* A clean item is pushed into a three-entry output queue.
* A non-canonical item raises ``o_bad_valid`` with its index and flags,
  and nothing after it is pushed.
* An item with a beat that had an error response stops the release
  without a report. The DMA has already reported the error, so the
  controller ends the job as AXI_ERROR.

An issue is allowed while fewer than three items sit in the read stage and
the queue together, which sustains one item a cycle. When a slot's last
item issues, the slot's arrival bits clear and the slot is free for chunk
c + 8. ``i_abort`` stops requests and releases at once. Beats that still
arrive are counted and dropped without a RAM write. Items already in the
queue are still offered until taken, so an offered item is never
withdrawn. ``o_idle`` is high when no requested beat is
outstanding, no request is offered and no item is in the read stage, the
queue or the slots of an unfinished pass.

Recoder
~~~~~~~

The recoder registers the shift c K p of the pass and a mask of the bits
below it from ``i_pass``, so ``i_pass`` must be steady for two cycles
before the pass's first item. The carry into window pK is 1 exactly when
s mod 2^(cpK) exceeds T mod 2^(cpK), where T has bit c - 1 of every window
set. Stage 1 compares the masked scalar with the masked T in eight limbs
of 32 bits and shifts the pass's K windows out of the scalar. Stage 2
combines the limbs into the carry, runs it through the K windows and forms
each digit's magnitude, sign and bucket. Stage 3 holds the item's digits
with a mask of the nonzero ones, cleared for a point at infinity, and
gives one accumulation item a cycle, lowest window first. An item without
a nonzero digit spends one cycle in stage 3.

Rates
~~~~~

With a memory of 150 cycles of read latency and a ready low on 20% of
cycles, a point costs 2.5 beats, so no loader can release more than 0.32
points per cycle from memory. The loader releases one item a cycle from
full slots, so at K = 1 the bus and not the loader sets the rate.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Make target
   * - release from memory, oldest due burst served first
     - 0.304 points per cycle
     - ``test-msm-stream-64``
   * - release from memory, due bursts served in random order
     - 0.266 points per cycle
     - ``test-msm-stream-64``
   * - release from eight full slots
     - 128 points in 129 cycles
     - ``test-msm-stream-64``
   * - recoder output, c 10 and K 4
     - 1,117 items in 1,130 cycles
     - ``test-msm-recoder-10-4-r``

The bench requires at least 0.25 points per cycle, the rate of four
windows a pass, from the memory that serves the oldest due burst first.
When the due bursts are served in random order, every burst shares the
bus with all the others and the eight slots turn over slower. That rate
lies near 0.25 and is reported without a limit, because it depends on the
memory's schedule more than on the loader.

Assertions
~~~~~~~~~~

The DMA checks that the ID pool never hands out a busy ID (the count of
busy IDs equals the bursts in flight), that no more than 32 reads are
outstanding, that every R beat belongs to an ID in use, that AR, AW, W and
its own inputs stay stable until accepted, that every AR burst is
aligned, at most 32 beats and inside one 4 KiB page, and that
``o_axi_rready`` is high outside reset. The loader checks that every beat
falls inside its slot's request and arrives once, that items leave in
index order and never past a reported offender, that the output and the
chunk request stay stable until accepted, and that a pass starts only
while idle. The recoder checks output stability, that every window lies
inside the job, and that ``i_pass`` is steady while items flow.

Unit testbenches
~~~~~~~~~~~~~~~~

The DMA and the loader are tested together against a memory model of
their own, which checks the burst rules, the 4 KiB boundary, one burst per
read ID and at most 32 reads outstanding. Every released item is compared
with the memory image, and the expected offender of a non-canonical job is
found from the image by the testbench. The recoder's expected items come
from the reference model's recoding.

.. list-table::
   :header-rows: 1

   * - Target
     - Contents
   * - ``make test-msm-stream``
     - N of 1, 15, 16, 17, 33, 129 and 300 with points and scalars that
       cross 4 KiB, garbage in the unused scalar half of odd N, nine kinds
       of non-canonical item each with a later second offender, read errors
       with their burst addresses, aborts and reset in mid-traffic, the DMA
       alone until its ID pool runs empty, descriptor, result and status
       transfers with their strobes and error responses, and the release
       rates, at ``FIELD_W`` 64, 384 and 64 in the macro models
   * - ``make test-msm-recoder``
     - every pass of 300 scalars with the extreme digits and the longest
       carry chains, at c and K of 4 and 1, 5 and 3, 7 and 3, 10 and 4,
       12 and 2, and 4 and 4
   * - ``make test-msm-stream-verilator``, ``make test-msm-recoder-verilator``
     - the same benches under Verilator, outside CI

Synthesis of the top level
--------------------------

``make synth-msm`` synthesizes ``bnt_msm_top`` at its defaults (384 bits on
BLS12-381, ``WINDOW_BITS`` 10, ``WINDOWS_PER_PASS`` 4, ``REDUCE_SEGMENTS``
16) at the ASAP7 slow corner against a 3,125 ps clock, with every RAM over
4,096 bits in register-file macros. The constraints in
``syn/bnt_msm_top.sdc`` follow those of the NTT engine's top level: input
and output delays of 940 ps for setup, 60 ps (inputs) and 20 ps (outputs)
for hold, a clock uncertainty of 60 ps for setup and 20 ps for hold, the
reset timed as a data input, and no false path or multicycle path.

The twelve 384-bit multipliers of the point adder are not synthesized with
the rest, because flat they would come to some six million cells. The
multiplier is synthesized once at 384 bits, as by
``make synth-mul-384``, and the rest of the top level takes it as a black
box with a timing model of its boundary. The multiplier registers its
inputs at once and drives its outputs from registers, so the model gives
each input bus a setup time and each output bus a clock-to-output delay,
the worst over its bits in the multiplier's own run. What was timed is
therefore:

* every path of the multiplier, by its own run (worst setup slack
  +794.9 ps, 497,016 cells, 77,719.7 um^2)
* every path of the rest of the top level, including those into and out of
  the twelve multipliers against the model (inputs due 31.7 ps before the
  clock, ``i_valid`` 60.5 ps and ``i_rst_n`` 271.4 ps, outputs valid
  101.8 ps after it)

The paths inside one multiplier are not timed together with the wires of
the whole, and the model's input pins load 1 fF each. The multiplier's run
took 156 s of processor time and 1.6 GB, and the rest of the top level
174 s and 1.3 GB.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
   * - cells outside the multipliers
     - 347,722 cells (76,202 registers) and 448 macros, 153,913 um^2
   * - cells with the twelve multipliers counted in
     - 6,311,914 cells, 1,086,549 um^2
   * - register-file macros
     - 300 of 128 x 64, 62 of 64 x 64, 86 of 32 x 46
   * - worst setup slack
     - -190.8 ps
   * - total negative slack
     - -37,965.9 ps
   * - endpoints with negative slack
     - 320, all step counts of the reducer's first-level chains
       (``u_reduce.u_chains.u_first.steps_r``)

The first runs missed the clock in four places, each mended in the RTL:

.. list-table::
   :header-rows: 1

   * - Path
     - Slack
     - Change
   * - loader: release index through the 128-bit arrival selects to the
       issue and its fan-out
     - -186 ps
     - the arrival of the item to be released is registered a cycle ahead
   * - queue: tail through the 64-bit descriptor address add
     - -114 ps
     - a 16-bit add below bit 22 and a registered increment of the ring
       base above it
   * - CSR: ``i_paddr`` through the register select to ``o_prdata``
     - -109 ps
     - the read data is registered in the setup phase
   * - scheduler retry flag through the bucket lookup into the
       ``PERF_RETRIES`` adder
     - -1.2 ps
     - the retry flag is registered in the CSR block

With the first three changes the worst slack was -1.2 ps, on the retry
flag, the best figure reached. Once it was
registered, the reducer's choice of the next first-level chain came up
short instead (-65.7 ps), and -190.8 ps once the reducer's sequencer was
split into its first-level chains, second level and combination. The path
runs from the running flag through the 64 chains' requests and the
rotating pick to the decrement of the chosen chain's step count. It was
not on the list of the earlier runs because synthesis trades slack across
the whole design by its own estimate of the layout, by which this run
meets the clock with 76 ps to spare. No change was made for it, so the
top level misses the clock at the figures in the table above.
