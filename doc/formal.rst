Bandoneon-NTT formal proofs
===========================

Eight units are proved with SymbiYosys at small builds. Of the NTT engine
they are the FIFO, the tag pool of the read DMA, the command queue, the
buffer ownership of the sequencer and the Montgomery multiplier, the last
as a chain of proofs that meet at cut points. Of the MSM engine they are
the bucket scheduler, the reducer's chain sequencing and the loader's
release. Each proof wraps the unit in a harness that drives it from free
inputs, keeps its own reference state and computes one flag per property,
which a small check module asserts. The multiplier harnesses assert their
properties themselves. Every property is also written as concurrent SVA in
a bind file, and the same harness runs in the simulator under a random
testbench that checks those assertions.

The proof reader takes immediate assertions and single-expression clocked
assertions only. The units' own concurrent assertions use implications, so
the proofs read the RTL with assertions ignored and those assertions are
checked in the simulation runs instead. The harnesses read a few internal
registers by hierarchical name where a property concerns internal state
(the tag pool's free bits, the descriptor tag's busy flag, the descriptor
response held by the command queue, the sequencer's early finish and
abort flush, which give buffers back without a port event, and the FIFO's
pointers and storage). The multiplier harnesses read the nets at their
cut points and the levels of the compressor tree. The MSM harnesses read
the internal state that makes their properties inductive, listed under MSM
engine proofs below.

Properties
----------

A bounded proof of depth N covers every input sequence of N cycles from
reset, the reset cycle included.

.. list-table::
   :header-rows: 1

   * - Property
     - Unit and build
     - Proof
     - Engine
     - Assertion twin
   * - ``fifo_order``: an entry leaves exactly when every entry pushed
       before it has left, with its data, so nothing is lost, duplicated
       or reordered
     - ``bnt_fifo``, ``WIDTH`` 8, ``DEPTH`` 3, 4 and 16
     - proved unbounded
     - abc pdr (3 and 4), smtbmc bitwuzla k-induction of depth 6 (16)
     - ``fifo_order``
   * - ``fifo_flags``: ``o_empty`` and ``o_full`` match the reference
       occupancy
     - ``bnt_fifo``, ``DEPTH`` 3, 4 and 16
     - proved unbounded
     - as above
     - ``fifo_empty``, ``fifo_full``
   * - ``fifo_count``: occupancy never exceeds ``DEPTH`` (no overflow or
       underflow)
     - ``bnt_fifo``, ``DEPTH`` 3, 4 and 16
     - proved unbounded
     - as above
     - ``fifo_count``, ``fifo_tracked_held``
   * - ``fifo_state``: the FIFO's count equals the reference occupancy, the
       write pointer is the read pointer plus the count modulo ``DEPTH``,
       and the tracked entry is stored at the read pointer plus the number
       of entries ahead of it
     - ``bnt_fifo``, ``DEPTH`` 3, 4 and 16
     - proved unbounded
     - as above
     - ``fifo_pointers``, ``fifo_tracked_slot``
   * - ``dma_unique``: no read address is issued with an ID whose burst is
       still outstanding
     - ``bnt_dma_rd``, ``LOG_ONCHIP`` 4, ``FIELD_W`` 16
     - bounded, depth 24
     - smtbmc bitwuzla
     - ``dma_unique``
   * - ``dma_free``: a data tag is free exactly when no read address, burst
       or unprocessed last beat holds it, so it is freed once, on the cycle
       after its last beat. The descriptor tag's busy flag follows the same
       rule
     - ``bnt_dma_rd``, ``LOG_ONCHIP`` 4
     - bounded, depth 24
     - smtbmc bitwuzla
     - ``dma_free``, ``dma_desc_busy``
   * - ``dma_progress``: with loads pending, no burst outstanding and no
       read address waiting, a load completes or a burst is issued within
       6 cycles
     - ``bnt_dma_rd``, ``LOG_ONCHIP`` 4
     - bounded, depth 24
     - smtbmc bitwuzla
     - ``dma_progress``
   * - ``cmdq_order``: every status write goes to the oldest ring entry
       without an OKAY status, and only to an entry that software has
       appended. A status word whose write failed is therefore written
       again, at its own entry, before any later one
     - ``bnt_cmd_queue``, ``LOG_ONCHIP`` 4, ``FIELD_W`` 16, ring of 5
     - bounded, depth 28
     - smtbmc bitwuzla
     - ``cmdq_order``
   * - ``cmdq_status``: a status word from the sequencer is written to the
       ring entry of its own job
     - ``bnt_cmd_queue``, ring of 5
     - bounded, depth 28
     - smtbmc bitwuzla
     - ``cmdq_status``
   * - ``cmdq_in_flight``: at most three jobs between descriptor fetch and
       OKAY status write, at most three reported by ``o_jobs`` and at most
       three with the sequencer
     - ``bnt_cmd_queue``, ring of 5
     - bounded, depth 28
     - smtbmc bitwuzla
     - ``cmdq_in_flight``
   * - ``cmdq_jobs``: ``o_jobs`` equals the number of jobs counted from the
       cycle after their fetch handshake (``o_dfetch_valid`` and
       ``i_dfetch_ready``) until their OKAY status write, less failed
       fetches, and ``o_busy`` is high exactly when that number is not zero
       or a status write is offered or not yet answered
     - ``bnt_cmd_queue``, ring of 5
     - bounded, depth 28
     - smtbmc bitwuzla
     - ``cmdq_jobs``
   * - ``cmdq_dispatch``: a job handed to the sequencer is for an appended
       entry, never for an entry whose last job handed over has no OKAY
       status yet, and further along the ring than the job handed over
       before it while that one has none. No entry is handed over twice and
       jobs leave in ring order
     - ``bnt_cmd_queue``, ring of 5
     - bounded, depth 28
     - smtbmc bitwuzla
     - ``cmdq_dispatch``
   * - ``cmdq_rewrite``: after a failed status write the next status write
       carries the same word
     - ``bnt_cmd_queue``, ring of 5
     - bounded, depth 28
     - smtbmc bitwuzla
     - ``cmdq_rewrite``
   * - ``cmdq_held``: after a failed status write no status write is
       offered until the enable has been low and then high again
     - ``bnt_cmd_queue``, ring of 5
     - bounded, depth 28
     - smtbmc bitwuzla
     - ``cmdq_held``
   * - ``cmdq_fetch_order``: every fetch handshake is for the entry after
       the one last taken, or for the same entry again after its fetch
       failed, and only for an appended entry
     - ``bnt_cmd_queue``, ring of 5
     - bounded, depth 28
     - smtbmc bitwuzla
     - ``cmdq_fetch_order``
   * - ``cmdq_fetch_enable``: ``o_dfetch_valid`` is high only while the
       enable is high and was high in the cycle before, so a fetch not
       taken before the enable falls is never offered after it
     - ``bnt_cmd_queue``, ring of 5
     - bounded, depth 28
     - smtbmc bitwuzla
     - ``cmdq_fetch_enable``, ``cmdq_fetch_enable_past``
   * - ``cmdq_fetch_held``: after a failed status write, from the first
       cycle with the enable low, no fetch is offered until every job in
       flight has its OKAY status write
     - ``bnt_cmd_queue``, ring of 5
     - bounded, depth 28
     - smtbmc bitwuzla
     - ``cmdq_fetch_held``
   * - ``cmdq_fetch_quiet``: after a failed status write no fetch
       handshake takes place from the second cycle after the failed
       response until every job in flight has its OKAY status write, so no
       descriptor fetch starts on the read address channel later than the
       third cycle after the failing B response
     - ``bnt_cmd_queue``, ring of 5
     - bounded, depth 28
     - smtbmc bitwuzla
     - ``cmdq_fetch_quiet``
   * - ``seq_scratchpad``: a load never takes a scratchpad buffer that
       another job holds, and every compute and store uses the buffer its
       own job loaded
     - ``bnt_seq``, ``LANES`` 1, ``LOG_ONCHIP`` 4, ``FIELD_W`` 16, slots in
       job order (``owners``) and any free slot (``any_slot``)
     - bounded, depth 20 (``owners``) and 16 (``any_slot``)
     - smtbmc bitwuzla
     - ``seq_sp_take``, ``seq_sp_compute``, ``seq_sp_store``
   * - ``seq_twiddle``: a table build or a second-source load never takes a
       twiddle buffer that another job holds, and every compute reads stage
       and factor tables its own job built
     - ``bnt_seq``, ``LANES`` 1, ``LOG_ONCHIP`` 4, both tasks
     - bounded, depth 20 and 16
     - smtbmc bitwuzla
     - ``seq_tw_take``, ``seq_tw_load``, ``seq_tw_stages``,
       ``seq_tw_factors``
   * - multiplier output bound and identity
     - ``bnt_mont_mul``, ``FIELD_W`` 16, ``MODULUS`` 0x3001
     - see Multiplier proof chain
     - smtbmc bitwuzla
     - ``mul_bound``, ``mul_identity``, ``mul_latency``
   * - ``sched_one_per_bucket``: a bucket is read only while no
       accumulation into it is in flight between its read and its
       write-back, and never in the cycle of its write. Every addition
       enters the adder two cycles after its bucket read, with that
       bucket's tag, the bucket data as ``i_p1`` and Z = R mod q
     - ``bnt_msm_sched``, ``FIELD_W`` 4, ``MODULUS`` 13, ``WINDOW_BITS`` 2,
       ``WINDOWS_PER_PASS`` 2 (4 buckets), ``QUEUE_DEPTH`` 3, 4 and 8
     - proved unbounded
     - smtbmc bitwuzla k-induction, depth 4
     - ``sched_read_free``, ``sched_add_aligned``
   * - ``sched_once``: for a symbolic class of items (bucket address, x,
       and y after the sign of the digit), the additions of the class never
       outnumber the items of the class taken in, and ``o_idle`` is high only
       when every item taken in has been issued. Every item is therefore
       issued exactly once, with its own point and sign
     - ``bnt_msm_sched``, as above
     - proved unbounded
     - as above
     - ``sched_class_held``, ``sched_idle_empty``
   * - ``sched_wait``: a retry entry whose bucket stays free waits at most
       2 ``QUEUE_DEPTH`` - 3 cycles and issues in the next, and the input
       item whose bucket stays free waits at most ``QUEUE_DEPTH`` cycles
       (see Scheduler wait bound)
     - ``bnt_msm_sched``, as above
     - proved unbounded
     - as above
     - ``sched_queue_wait``, ``sched_stream_wait``
   * - ``sched_state``: the items held equal the input FIFO, retry queue and
       issue stages, class by class, the queue entries hold distinct slots
       and the free bitmap is their complement, and the busy bitmap marks
       exactly the buckets between decision and write-back
     - ``bnt_msm_sched``, as above
     - proved unbounded
     - as above
     - ``sched_held_count``
   * - ``reduce_read_settled``: no read of chain RAM A, B or C or of the
       window RAM hits an entry on which an addition is pending, from the
       operand stage of the addition that writes the entry until its sum
       returns, and no two additions are pending on one entry
     - ``bnt_msm_reduce``, ``FIELD_W`` 4, ``WINDOW_BITS`` 4,
       ``SCALAR_MODULUS`` 251 (3 windows), ``WINDOWS_PER_PASS`` and
       ``REDUCE_SEGMENTS`` of 1 and 4, 2 and 4, 4 and 2, and 2 and 2 with
       ``PRIORITY_T_FIRST``
     - proved unbounded
     - smtbmc bitwuzla k-induction, depth 4
     - ``reduce_read_a_settled``, ``reduce_read_b_settled``,
       ``reduce_read_c_settled``, ``reduce_read_window_settled``
   * - ``reduce_chain_order``: from every start, the additions of each
       first-level chain alternate R, T, R, T beginning with R, and those of
       each window's U, V chain alternate U, V beginning with U, so a chain
       issues its next R only after the T that reads the current R
     - ``bnt_msm_reduce``, as above
     - proved unbounded
     - as above
     - ``reduce_r_after_t``, ``reduce_u_after_v``, and in simulation only
       ``reduce_pass_complete`` (no T or V owed when a pass ends)
   * - ``reduce_state``: the busy, owed and step flags of the first-level
       chains, the second level and the combination match the additions in
       the read and operand stages and the pending entries
     - ``bnt_msm_reduce``, as above
     - proved unbounded
     - as above
     - none
   * - ``loader_order``: the k-th item taken since a start has index k and
       k is below N, and ``o_done`` means that all N items were taken
     - ``bnt_msm_loader``, ``FIELD_W`` 8, ``MODULUS`` 251,
       ``SCALAR_MODULUS`` 241, every N from 1 to 2^26
     - proved unbounded
     - smtbmc bitwuzla k-induction, depth 3
     - ``loader_release_order``, ``loader_done_all``
   * - ``loader_state``: the release counters, the read stage and the
       output queue hold consecutive indices from the count taken, and no
       more items are in flight than were issued
     - ``bnt_msm_loader``, as above
     - proved unbounded
     - as above
     - ``loader_issued_held``
   * - ``loader_lowest_bad``: for a symbolic watched index taken at each
       start, a report of that index means that all its beats arrived
       without an error response and that it offends, with the reported
       point and scalar flags; a report of a higher index means that it was
       clean; no item at or after an offending or failed item is released;
       and ``o_done`` means that the watched item, if below N, was clean
     - ``bnt_msm_loader``, as above
     - bounded, depth 16
     - smtbmc bitwuzla
     - ``loader_report_watched``, ``loader_report_lowest``,
       ``loader_stop_at_bad``, ``loader_done_clean``

In the command queue harness a fourth job in flight first becomes possible
at step 26 (found with the deliberate bug below), so the bound of 28
covers states with three jobs in flight but only a few cycles of them. The
``cmdq.reach`` task searches the same 28 steps for two covers. The first
OKAY answer to a status word written a second time (``cmdq_rewritten``) is
reached at step 18, after a failed status write, the enable low and high
again and the second write. The first fetch after the kept status words
have all been written (``cmdq_fetch_resumed``) is reached at step 21.

The command queue as it was before failed status words were kept and
unsent fetches were withdrawn fails the proof as below, each property at
its first failure in one run with ``smtbmc --keep-going``. ``cmdq_order``,
``cmdq_status``, ``cmdq_in_flight`` and ``cmdq_held`` hold on it to depth
28. That queue dropped the later status words and fetched their jobs
again, so it wrote no status word early or out of order. ``cmdq_held``
fails on the deliberate bug below that resumes status writes without the
enable falling. In simulation the earlier queue fires every twin except
``cmdq_order``, ``cmdq_status`` and ``cmdq_held``.

.. list-table::
   :header-rows: 1

   * - Property
     - First failure on the earlier queue
   * - ``cmdq_jobs``
     - step 4
   * - ``cmdq_fetch_enable``
     - step 4
   * - ``cmdq_fetch_held``
     - step 14
   * - ``cmdq_fetch_quiet``
     - step 14
   * - ``cmdq_fetch_order``
     - step 16, entry 0 fetched again after its status write failed
   * - ``cmdq_dispatch``
     - step 22, entry 0 handed to the sequencer a second time
   * - ``cmdq_rewrite``
     - step 23

At ``DEPTH`` 16 the FIFO properties are proved together with
``fifo_state``, which makes them inductive, so k-induction closes at a
depth of 6. Without it, abc pdr did not finish in 10 minutes and a bounded
proof stalled at step 19.

Multiplier proof chain
----------------------

The whole multiplier at ``FIELD_W`` 16 and ``MODULUS`` 0x3001 is not
decided by the solver in one proof, because it has to show that the
Karatsuba product equals the product. It is proved instead as a chain of
proofs, one per module, joined at cut points. A proof script cuts a net
with ``cutpoint``, which removes the net's driver and gives the net a free
value in every cycle. Every cut net is covered by the proof of the module
that drives it, and the proof above the cut either holds for any value of
the net or assumes exactly what that proof shows.

.. list-table::
   :header-rows: 1

   * - Proof
     - Module and build
     - Nets cut
     - Property
     - Kind
     - Assertion twin
   * - ``mul.prefix``
     - ``bnt_prefix_adder``, ``WIDTH`` 2, 3, 5, 9, 16, 25, 48 and 64
     - none
     - ``{o_carry, o_sum}`` is the plain sum of ``i_a``, ``i_b`` and
       ``i_carry``
     - k-induction, depth 2
     - ``prefix_sum``
   * - ``mul.adder``
     - ``bnt_mul_adder`` through its ports, ``WIDTH`` and ``STAGES`` of
       4 and 1, 5 and 1, 8 and 1, 10 and 1, 16 and 1, 25 and 1, 34 and 1,
       35 and 1, 51 and 2, 65 and 2, 70 and 2, 102 and 3, 128 and 3, 256
       and 4, 265 and 5
     - none
     - the outputs equal the plain sum of the inputs ``STAGES`` cycles
       earlier
     - k-induction, depth 5
     - ``adder_sum``
   * - ``mul.adder_wide``
     - ``bnt_mul_adder`` through its ports, ``WIDTH`` and ``STAGES`` of
       384 and 6, 393 and 7
     - none
     - as ``mul.adder``
     - k-induction, depth 8
     - ``adder_sum``
   * - ``mul.leaf``
     - ``bnt_mul_leaf``, ``OP_W`` 5
     - none
     - ``o_product`` is the plain product of the operands 2 cycles earlier
     - k-induction, depth 3
     - ``leaf_product``
   * - ``mul.tree``
     - ``bnt_mul_tree``, 126 rows of 32 bits (the product's tree)
     - none
     - every column of every 3:2 compressor is a full adder, its carry one
       column up and the top column's carry dropped, the other rows are
       copied, each level reads the level before it, exactly 3 levels end
       in a register, and ``o_sum`` and ``o_carry`` are the last two rows
     - k-induction, depth 1
     - ``tree_sum`` (the sum of the outputs is the sum of the rows 3 cycles
       earlier)
   * - ``mul.product``
     - ``bnt_mul_product``, ``FIELD_W`` 16
     - leaf products, tree outputs (``sum``, ``carry``)
     - the leaf operands are the Karatsuba digit sums of ``i_a`` and ``i_b``
       2 cycles earlier, the rows of each leaf add up to the merge of that
       leaf alone plus the constant left by its complemented rows, the
       constant row cancels those constants, ``o_product_lo`` is the low
       half of ``sum + carry`` one cycle earlier and ``o_product_hi`` the
       high half two cycles earlier
     - k-induction, depth 4
     - ``product_split``, ``product_rows``, ``product_add``, and in
       simulation only ``product_value`` (the low and high halves of a·b)
   * - ``mul.low``
     - ``bnt_mul_low``, ``FIELD_W`` 16
     - none
     - ``o_m`` is ``i_product_lo * 0x2fff`` modulo 2^16, 2 cycles earlier
     - k-induction, depth 3
     - ``low_product``
   * - ``mul.reduce``
     - ``bnt_mul_low`` and ``bnt_mul_reduce`` with the multiplier's
       alignment delay, ``FIELD_W`` 16
     - none
     - for any Ma below P^2, ``c < P`` and ``c * 2^16`` is Ma + Mb·P or
       that less P·2^16, 5 cycles later
     - bounded, depth 8
     - ``reduce_bound``, ``reduce_identity``
   * - ``mul.full``
     - ``bnt_mont_mul``, ``FIELD_W`` 16
     - ``product_lo``, ``product_hi``
     - With ``product_lo`` assumed to be the low half of ``a_r * b_r`` 8
       cycles earlier and ``product_hi`` the high half 9 cycles earlier,
       ``o_c < MODULUS``, ``o_c * 2^16`` equals a·b + Mb·P or that less
       P·2^16, and ``o_valid`` follows ``i_valid`` by ``MUL_LATENCY``
       cycles.
     - bounded, depth 36
     - ``mul_bound``, ``mul_identity``, ``mul_latency``

The merge is checked leaf by leaf and the tree column by column because
the sums were not decided whole. With free leaf products, the merge
through the tree and the adds against K(L) was still undecided after 7
minutes with bitwuzla and after 3 minutes with yices and boolector. The 126
rows against K(L) with the tree cut, the tree alone against the sum of its
rows, and one tree level against the sums of its groups were each still
undecided after 1 to 4 minutes.

The chain gives the whole multiplier as follows, with L the 27 leaf
products and K the nested merge that the harness writes out, which takes
the low, high and half-sum products of a level to high·2^2h + (sum - low -
high)·2^h + low.

#. Summed over its columns with their weights, each compressor keeps the
   sum of its rows modulo 2^32, so ``sum + carry`` is the sum of the 126
   rows 3 cycles earlier (``mul.tree``).
#. The rows of each leaf add up to K of that leaf alone plus the constant
   that its complemented rows leave, and the constant row cancels those
   constants (``mul.product``). Rows are numbered over the valid Karatsuba
   terms in order and the harness checks that there are exactly 125 of
   them, so each row other than the constant belongs to one leaf. K is
   linear, so the rows add up to K(L).
#. ``o_product_lo`` and ``o_product_hi`` are the halves of ``sum + carry``
   one and two cycles earlier (``mul.product``), so they are the halves of
   K(L) taken 4 and 5 cycles earlier.
#. Each leaf product is the product of its operands 2 cycles earlier
   (``mul.leaf``), and the operands are the digit sums of the inputs 2
   cycles before that (``mul.product``). A digit sum adds the 2-bit digits
   of the input that the leaf's three levels select, all of them where a
   level takes the half sum. By the Karatsuba identity ("How to
   optimize Montgomery modular multiplication on FPGA", section 4), applied
   at each of the three levels, K of these products is a·b. So
   ``bnt_mul_product`` gives the low half of a·b 8 cycles after its inputs
   and the high half 9 cycles after, which is what ``mul.full`` assumes
   at its cut.
#. ``mul.full`` proves the bound, the identity and the latency of
   ``bnt_mont_mul`` with the real ``bnt_mul_low`` and ``bnt_mul_reduce``,
   the operand registers, the alignment delays and the output pad.

Every carry-propagate add stays in place in the proof of the module that
holds it, so the proofs above cover the adds at 16 bits. ``mul.prefix``
and ``mul.adder`` prove them on their own, through their ports, also at the
stage splits of the 256-bit and 384-bit builds. The adds of six and seven
stages are proved apart (``mul.adder_wide``), because k-induction at depth
5 does not close on them. Steps 2 and 4 rest on the Karatsuba
identity and on the linearity of K, which are algebra and are not checked
by a solver. The latencies are
literal numbers in the harnesses, and ``mul.product`` checks at elaboration
that 2 + 2 + 4 is the package's product latency.

The datapath has no feedback, so a state from the first valid output on is
reached at that step by some input sequence, and the bounded proofs
therefore cover every later cycle. ``mul.full`` checks up to step 35, the
first valid output of operands entering right after reset, and
``mul.reduce`` up to step 7, two steps past its first output.

At 256 and 384 bits the multiplier runs the same RTL with other
parameters, so the 16-bit chain says nothing directly about their constants
(the CSD digits of Q and P, the product and reduction constants, the
rounding columns), their 35-bit and 51-bit leaves, their larger trees or
their latency padding, and only the adds are proved at their sizes. The
256-bit multiplier is checked in simulation against the Python model
(``make test-mul``) and inside the lanes and top-level cases. The 384-bit
multiplier and the 64-bit build of the MSM test prime are checked in
simulation against the same model alone (``make test-mul-384`` and
``make test-mul-64q``).

MSM engine proofs
-----------------

The MSM harnesses replace the point adder by the set of additions in
flight. An addition joins the set when it enters the adder, and its sum may
return in any later cycle, in any order, exactly once, one sum a cycle.
Sums of the other unit's tag kinds pass by in the other cycles. The
engine's adder returns every sum exactly ``PADD_LATENCY`` cycles after its
addition, which is one of these behaviours, so the proofs hold for every
adder latency. Bucket data arrive ``BUCKET_RD_LATENCY`` cycles after the
read with free contents, and the outputs of the reducer's chain RAMs and of
the loader's coordinate and scalar RAMs are cut points, because no property
depends on the values that they hold. The simulations use an adder of
exactly ``PADD_LATENCY`` cycles, as the units' own assertions require.

The scheduler's class argument needs no tag in the design. The class is a
symbolic constant (bucket address, x and y after the sign), the harness
counts the items of the class taken in and the additions of the class that
leave, and the proof holds for every class, so the additions are the items
taken in, each once, with its own point. The scheduler harness reads the
input FIFO, the retry queue with its slot RAM and free bitmap, the busy
bitmap, the three issue stages and the decision signals. The reducer
harness reads the reducer's RAM read ports, its operand stage and the flags
of ``bnt_msm_reduce_first``, ``bnt_msm_reduce_second`` and
``bnt_msm_reduce_chains``, and the loader harness reads the release
registers, the read stage and the output queue.

Scheduler wait bound
~~~~~~~~~~~~~~~~~~~~

Let Q be ``QUEUE_DEPTH``. In every cycle in which a retry entry waits with
its bucket free, the retry head issues, or the blocked head moves to the
tail, or an input item is pushed behind the blocked head into a queue that
is not full (a stall). The first two move the entry one place up. A stall
needs a free place, and only a head issue without a push frees one. With a
entries ahead of the entry in a queue of n entries, the entry reaches the
head after a moves and at most (Q - n) + (a - 1) stalls, because the move
that brings it to the head cannot be followed by a stall, since the entry
then issues at once. With a at most n - 1 and n at most Q, the entry waits
at most 2Q - 3 cycles and issues in the next. An input item whose bucket
is free waits only while the retry head issues, no item is pushed in such
a cycle, and the queue shrinks by one each time, so the item waits at most
Q cycles.

The harness counts the consecutive cycles in which the watched entry, or
the head of the input FIFO, waits with its bucket free and restarts the
count when the bucket is busy. An entry whose bucket is taken by another
item of the same bucket starts its count anew, so the bound holds for
waits with the bucket free, not for an entry's whole stay in the queue.
The proofs hold for Q of 3, 4 and 8. A bounded search at Q = 3, with each
bound lowered by one in a copy of the harness, found waits of exactly 3
cycles in the queue and 3 at the input, so both bounds are reached. At
the engine's Q of 32 the bounds are 61 and 32 cycles, which the argument
gives but no proof checks, because the k-induction step at 16 and at 32
had not finished after 10 minutes.

Loader bound
~~~~~~~~~~~~

``loader.order`` proves the release order for every N and every order of
beats. ``loader.bad`` is bounded at depth 16, which covers a pass start,
the first chunk's requests and the beats of its first items in any order,
with errors and aborts. ``loader.reach`` searches the same depth for a
release and for a report of item 1 and finds both at step 14, while item 2
is reached by neither within 16 steps. The bounded proof therefore checks
the report of the lower of the first two items, with the beats of the
second allowed to arrive first. It does not reach a third item, a second
chunk or the reuse of a slot. The checks of later items are covered by the
simulation of the same harness and by ``make test-msm-stream``. A run at
depth 20 had checked 18 steps after 11 minutes of CPU time and was
stopped.

Environments
------------

The NTT harnesses give their unit a legal environment by construction,
so their proofs use no assumptions. The MSM harnesses drive every input
freely and keep only the rules that the unit's neighbours guarantee, as
assumptions named after the rule.

The FIFO environment pushes only when the FIFO is not full or pops in the
same cycle, and pops only when it is not empty. One pushed entry at a time
is tracked, chosen by a free input, together with the number of entries
ahead of it.

The read DMA receives loads of 2 to ``2^LOG_ONCHIP`` elements at any
beat-aligned address of the first 8 KiB, so bursts also split at page
boundaries, and descriptor fetches at any time. Read data comes only for
bursts whose address was accepted, with exactly the burst's beat count,
interleaved across IDs in any order. Any data beat may carry SLVERR.

The command queue's software appends while one ring entry stays free.
Descriptor fetches are answered with two beats, either of which may carry
SLVERR. The ring index is placed in the descriptor's source and destination
and the control word is free, so bad descriptors are mixed in. The
sequencer takes jobs at any time and returns the results of running jobs in
any order, with the ring index in the result's index field. Every status
write is answered once, with OKAY, SLVERR or DECERR chosen freely.
``i_abort`` is free, and so is ``i_enable`` except in the cycle after
``o_qerr_valid``, where it is held low because the register block clears
``CTRL.ENABLE`` there.

The sequencer receives resident jobs of every kind with free wait masks.
The ``owners`` task gives slots in job order, as the command queue hands
them out, and the ``any_slot`` task lets a job take any free slot. Table
builds, loads, computes and stores end in any order, each exactly once. A
store ends only after its buffer has been read, and table builds and loads
may report a bad root or an AXI error. ``i_abort`` is free. A buffer is
held from the request that first writes it until the store has read it (a
scratchpad buffer) or the job's compute is done (a twiddle buffer), or until
the job fails early or is flushed.

The scheduler takes any item in any cycle, under the recoder's rule
``recoder_window_in_pass`` (the window is below ``WINDOWS_PER_PASS``).
Items may change while not taken, and y is free, so the negation is
checked modulo 2^``FIELD_W``. Sums follow ``adder_returns_issued``: a
sum of kind ``PADD_ACCUMULATE`` returns only for an addition in the adder,
and no other sum leaves in the same cycle.

The reducer's controller follows ``controller_starts_idle``: a reduction
or a combination starts only while ``o_idle`` is high, never both at
once, and a reduction only on a pass with windows. ``i_abort`` is free,
and sums follow ``adder_returns_issued`` with the kind of their addition.

The loader's controller follows ``controller_starts_idle``: a pass starts
only while ``o_idle`` is high, with N from 1 to 2^26 and any base
addresses. The DMA follows ``dma_beat_requested``: a beat comes only for a
beat of a request that has been accepted and has not yet returned, so
every beat returns once, in any order and at any time after its request,
with free data and a free error bit. The DMA's and the recoder's readies
and ``i_abort`` are free.

Running
-------

``make formal`` runs every proof but those in ``FORMAL_LONG`` and fails
on a failed or undecided proof and on any tool error. A proof still
running after ``FORMAL_TIMEOUT`` seconds (1,800 by default) is stopped and
fails. ``make formal-long`` runs the proofs in ``FORMAL_LONG``, which take
too long for every CI run. Only ``seq.owners`` is there.

The table gives each proof's wall time as measured by ``/usr/bin/time``
around ``make formal-proof-<proof>``, and its CPU time as the proof tool
reports it. The proofs ran at most three at a time on a shared 8-core
machine whose load average stayed between 27 and 43, so the wall times are
two to four times the CPU times. ``make -j3 formal`` took 579 seconds
under that load, and ``make -j8 formal`` was not timed. On an idle 8-core
machine its wall time is expected to come close to the longest CPU time in
it, that of ``seq.any_slot`` (165 and 178 seconds in two runs). The rows of
``mul.adder``, ``mul.adder_wide`` and ``mul.product`` were measured after
their harnesses changed, one proof at a time, with a load average of about 17 on the
machine. The MSM rows were measured two proofs at a time with a load
average of about 45, and their CPU time is the user time that
``/usr/bin/time`` reports, 440 seconds in all, of which ``loader.bad``
and ``loader.reach`` take 118 and 141. The loader rows are from the loader
that registers its release readiness a cycle ahead. The row of ``seq.owners`` is from a later run of ``make
formal-long`` on the current RTL, beside a synthesis, with a load average
of 20 to 40. The command queue rows are from runs after failed status
writes entered its harness, one proof at a time with a load average of 8
to 13.

.. list-table::
   :header-rows: 1

   * - Proof
     - Kind
     - Wall time (s)
     - CPU time (s)
   * - ``fifo.depth3``, ``fifo.depth4``
     - abc pdr
     - 6, 20
     - 1, 2
   * - ``fifo.depth16``
     - k-induction, depth 6
     - 6
     - 1
   * - ``dma.tags``
     - bounded, depth 24
     - 142
     - 49
   * - ``cmdq.ring5``
     - bounded, depth 28
     - 149
     - 147
   * - ``cmdq.reach``
     - cover, depth 28
     - 34
     - 32
   * - ``seq.any_slot``
     - bounded, depth 16
     - 327
     - 165
   * - ``seq.owners`` (``make formal-long``)
     - bounded, depth 20
     - 203
     - 198
   * - ``mul.prefix``
     - k-induction, depth 2
     - 18
     - 5
   * - ``mul.adder``
     - k-induction, depth 5
     - 85
     - 56
   * - ``mul.adder_wide``
     - k-induction, depth 8
     - 75
     - 62
   * - ``mul.leaf``
     - k-induction, depth 3
     - 6
     - 0
   * - ``mul.tree``
     - k-induction, depth 1
     - 52
     - 34
   * - ``mul.product``
     - k-induction, depth 4
     - 70
     - 62
   * - ``mul.low``
     - k-induction, depth 3
     - 6
     - 1
   * - ``mul.reduce``
     - bounded, depth 8
     - 105
     - 31
   * - ``mul.full``
     - bounded, depth 36
     - 73
     - 36
   * - ``sched.queue3``, ``sched.queue4``, ``sched.queue8``
     - k-induction, depth 4
     - 8, 8, 57
     - 7, 7, 23
   * - ``reduce.k1s4``, ``reduce.k2s4``, ``reduce.k4s2``, ``reduce.k2s2t``
     - k-induction, depth 4
     - 17, 49, 121, 36
     - 8, 27, 65, 18
   * - ``loader.order``
     - k-induction, depth 3
     - 53
     - 26
   * - ``loader.bad``
     - bounded, depth 16
     - 237
     - 118
   * - ``loader.reach``
     - cover, depth 16
     - 277
     - 141

``make formal-sim`` runs the harnesses under their random testbenches
(20,000 cycles each) with the twins bound in. Each run also fails when it
saw too little traffic, such as no tracked FIFO entry leaving the queue or
never three jobs in flight.

.. list-table::
   :header-rows: 1

   * - Run
     - Builds
   * - FIFO
     - ``DEPTH`` 3, 4 and 16
   * - read DMA
     - ``LOG_ONCHIP`` 4 and 6
   * - command queue
     - rings of 4 and 9 entries
   * - sequencer
     - slots in job order, and any free slot
   * - multiplier
     - ``FIELD_W`` 16
   * - multiplier parts
     - the harnesses of ``mul.prefix`` to ``mul.reduce``, ``FIELD_W`` 16,
       with the adds of ``mul.adder`` and ``mul.adder_wide`` in one harness
   * - scheduler
     - ``QUEUE_DEPTH`` 3 with a class of y = 0, and ``QUEUE_DEPTH`` 32
   * - reducer
     - ``WINDOWS_PER_PASS`` 2 and ``REDUCE_SEGMENTS`` 4, and 1 and 2 with
       ``PRIORITY_T_FIRST``
   * - loader
     - ``FIELD_W`` 8, passes of 1 to 300 items with one offender of five
       kinds and read errors

The twins were shown to fail on broken copies of the RTL, made by hand in a
build folder. These are deliberate test bugs and none of them is in the
project.

.. list-table::
   :header-rows: 1

   * - Unit
     - Deliberate bug
     - Twins that fired in simulation
     - Proof
   * - ``bnt_fifo``
     - read pointer not wrapped at ``DEPTH - 1`` (``DEPTH`` 3)
     - ``fifo_order``
     - ``fifo_order`` fails at step 8
   * - ``bnt_dma_rd``
     - free tag picked without looking at the free bits
     - ``dma_unique``, ``dma_progress``
     - ``dma_unique`` fails at step 5
   * - ``bnt_cmd_queue``
     - ring tail advanced when a status write starts instead of when it ends
     - ``cmdq_order``, ``cmdq_status``, ``cmdq_dispatch``,
       ``cmdq_fetch_order``
     - ``cmdq_order`` fails at step 12, ``cmdq_dispatch`` at 16 and
       ``cmdq_fetch_order`` at 21
   * - ``bnt_cmd_queue``
     - fetch allowed with three jobs in flight
     - ``cmdq_in_flight`` (ring of 9, a ring of 4 holds at most three jobs)
     - ``cmdq_in_flight`` fails at step 26
   * - ``bnt_cmd_queue``
     - status writes resumed after a failed one without waiting for the
       enable to fall
     - ``cmdq_held``
     - ``cmdq_held`` fails at step 15, the others hold to depth 28
   * - ``bnt_cmd_queue``
     - fetching resumed from the tail once the enable is back, before the
       kept status words are written
     - ``cmdq_fetch_order``, ``cmdq_fetch_held``, ``cmdq_dispatch``,
       ``cmdq_status``, and ``cmdq_order`` in the ring of 4
     - ``cmdq_fetch_order`` fails at step 17, ``cmdq_fetch_held`` at 18,
       ``cmdq_dispatch`` at 22, ``cmdq_order`` and ``cmdq_status`` at 25
   * - ``bnt_seq``
     - load issued without checking that the next scratchpad buffer is free
     - ``seq_sp_take``, ``seq_sp_compute``, ``seq_sp_store``
     - ``seq_scratchpad`` fails at step 12
   * - ``bnt_fifo``
     - read pointer held when a push meets a pop (``DEPTH`` 16)
     - ``fifo_order``, ``fifo_pointers``, ``fifo_tracked_slot``
     - ``fifo_order`` and ``fifo_state`` fail at step 4
   * - ``bnt_prefix_adder``
     - carry input dropped
     - ``prefix_sum``, ``adder_sum``, ``product_add``,
       ``product_value``, ``mul_bound``, ``mul_identity``
     - ``mul.prefix`` fails at step 0
   * - ``bnt_mul_adder``
     - carry between stages dropped
     - ``adder_sum`` (no adder of the 16-bit multiplier has two stages)
     - ``mul.adder`` fails at step 2, ``mul.adder_wide`` at step 6
   * - ``bnt_mul_leaf``
     - one partial product row shifted one column too far
     - ``leaf_product``, ``product_value``, ``mul_identity``
     - ``mul.leaf`` fails at step 2
   * - ``bnt_mul_tree``
     - majority of the 3:2 compressors reduced to a AND b
     - ``tree_sum``, ``leaf_product``, ``low_product``,
       ``product_value``, ``reduce_bound``, ``reduce_identity``,
       ``mul_bound``, ``mul_identity``
     - ``mul.tree`` fails at step 0
   * - ``bnt_mul_product``
     - subtracted leaf terms not complemented
     - ``product_rows``, ``product_value``, ``mul_bound``,
       ``mul_identity``
     - ``mul.product`` fails at step 0
   * - ``bnt_mul_split``
     - digit rows of the leaf operands of x taken from y
     - ``product_split``, ``product_value``, ``mul_identity``
     - ``mul.product`` fails at step 2
   * - ``bnt_mul_low``
     - negative CSD rows of Q not complemented
     - ``low_product``, ``reduce_identity``, ``mul_identity``
     - ``mul.low`` fails at step 2
   * - ``bnt_mul_reduce``
     - final subtraction removed
     - ``reduce_bound``, ``mul_bound``
     - ``mul.reduce`` fails at step 5, ``mul.full`` at step 35
   * - ``bnt_mont_mul``
     - operand register b loaded from ``i_a``
     - ``mul_identity``
     - ``mul.full`` fails at step 35
   * - ``bnt_msm_sched``
     - retry head issued without looking at its busy bit
     - ``sched_read_free``, ``sched_class_held``, ``sched_held_count``
     - ``sched_one_per_bucket`` and ``sched_state`` fail at step 6
   * - ``bnt_msm_sched``
     - slot of a push left marked free
     - ``sched_idle_empty``
     - ``sched_state`` fails at step 5, and without it ``sched_once`` at
       step 11
   * - ``bnt_msm_sched``
     - input item pushed into a full retry queue
     - ``sched_held_count``, ``sched_idle_empty``, ``sched_queue_wait``
     - ``sched_state`` fails at step 8, and without it ``sched_once`` at
       step 12
   * - ``bnt_msm_sched``
     - blocked head never moved to the tail
     - ``sched_queue_wait``
     - ``sched_state`` fails at step 9, and without it ``sched_wait`` at
       step 12
   * - ``bnt_msm_sched``
     - y = 0 of a negative digit replaced by q
     - ``sched_idle_empty`` (in the run whose class has y = 0)
     - ``sched_once`` fails at step 6
   * - ``bnt_msm_reduce_first``
     - next R step allowed before the T step that reads the current R
     - ``reduce_r_after_t``, ``reduce_read_a_settled``
     - ``reduce_chain_order`` fails at step 10 without ``reduce_state``
   * - ``bnt_msm_reduce_first``
     - T step allowed while its R step is in flight
     - ``reduce_r_after_t``, ``reduce_read_a_settled``
     - ``reduce_read_settled`` fails at step 8 without ``reduce_state``
   * - ``bnt_msm_reduce_second``
     - next U step allowed before the V step that reads the current U
     - ``reduce_u_after_v``, ``reduce_read_c_settled``
     - k-induction no longer closes (``reduce_state``); a bounded search
       without it did not reach the second level within 10 minutes
   * - ``bnt_msm_loader``
     - a point at infinity with a nonzero y not taken as offending
     - ``loader_stop_at_bad``, ``loader_done_clean``
     - ``loader_lowest_bad`` fails at step 12
   * - ``bnt_msm_loader``
     - items after an offending item not dropped
     - ``loader_release_order``
     - ``loader_order`` fails at step 13 without ``loader_state``

Known issues
------------

* The sequencer harness hands the sequencer resident jobs only, so the
  four-step controller inside ``bnt_seq`` has no proof. Its ordering and
  buffer rules are checked by the assertions of ``bnt_seq_fourstep`` and
  ``bnt_seq_fourstep_batches`` in every top-level case.

* The multiplier chain rests on the Karatsuba identity and on the
  linearity of the merge, which are algebra, not solver results. The
  chain is at 16 bits only, and the 256-bit multiplier is checked by
  simulation.

* ``seq.owners`` runs under ``make formal-long`` and not in CI, because it
  takes 267 seconds of CPU time. ``seq.any_slot``, which lets a job take
  any free slot, stays in ``make formal`` at a depth of 16 instead of 20.

* ``bnt_prefix_adder`` does not elaborate at ``WIDTH`` 1. No adder in the
  design has a chunk of one bit, so ``mul.prefix`` starts at 2.

* ``i_ring_reset`` is outside the command queue environment and is held
  low.

* A descriptor fetch decided in the cycle of a failed status write's
  response, while fetching is still allowed, is taken by the read DMA in
  the next cycle, before the enable falls. Its job counts in flight and
  keeps its outcome like the others, as the interface specification
  (Abort and queue errors) allows. ``cmdq_fetch_quiet`` therefore starts
  in the second cycle after the failed response.

* The bound of 28 reaches the OKAY of a status word written again at step
  18 and the first fetch after it at step 21 (``cmdq.reach``), so only
  short failures and recoveries are proved. Longer ones, such as a second
  failed write of the same word, are left to the random simulation, which
  counts failed and rewritten status words but not their combinations.

* ``loader.bad`` is bounded at depth 16, which reaches only the first two
  items of a pass (``loader.reach``), so the report of the lowest
  offender among later items, in a later chunk and after the reuse of a
  slot rests on simulation. The release order is proved for every N.

* The scheduler's wait bounds are proved at ``QUEUE_DEPTH`` 3, 4 and 8.
  The engine's depth of 32 is covered by the argument under Scheduler wait
  bound and by simulation, because the k-induction step at 16 and at 32
  did not finish in 10 minutes.

* The reducer proofs read the flags of ``bnt_msm_reduce_first``,
  ``bnt_msm_reduce_second`` and ``bnt_msm_reduce_chains`` and the
  reducer's RAM read ports by name, so a rename there must follow into
  the harness. ``reduce_pass_complete`` is checked in simulation only.

* The MSM proofs run at 4-bit and 8-bit fields, and the scheduler's
  negation q - y is checked at 4 bits only. The MSM harnesses compare the
  loader's checks with their own reading of the interface specification's
  canonical rules, written in the harness.
