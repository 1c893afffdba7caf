Bandoneon-NTT formal proofs
===========================

Five units are proved with SymbiYosys at small builds: the FIFO, the tag
pool of the read DMA, the command queue, the buffer ownership of the
sequencer and the Montgomery multiplier. Each proof wraps the unit in a
harness that drives it from free inputs, keeps its own reference state and
computes one flag per property. A small check
module asserts the flags. Every property is also written as concurrent SVA
in a bind file, and the same harness runs in the simulator under a random
testbench that checks those assertions.

The proof reader takes immediate assertions and single-expression clocked
assertions only. The units' own concurrent assertions use implications, so
the proofs read the RTL with assertions ignored and those assertions are
checked in the simulation runs instead. The harnesses read a few internal
registers by hierarchical name where a property concerns internal state
(the tag pool's free bits, the descriptor tag's busy flag, the descriptor
response held by the command queue, and the sequencer's early finish and
abort flush, which give buffers back without a port event).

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
     - ``bnt_fifo``, ``WIDTH`` 8, ``DEPTH`` 3 and 4
     - proved unbounded
     - abc pdr
     - ``fifo_order``
   * - ``fifo_flags``: ``o_empty`` and ``o_full`` match the reference
       occupancy
     - ``bnt_fifo``, ``DEPTH`` 3 and 4
     - proved unbounded
     - abc pdr
     - ``fifo_empty``, ``fifo_full``
   * - ``fifo_count``: occupancy never exceeds ``DEPTH`` (no overflow or
       underflow)
     - ``bnt_fifo``, ``DEPTH`` 3 and 4
     - proved unbounded
     - abc pdr
     - ``fifo_count``, ``fifo_tracked_held``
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
   * - ``cmdq_order``: every status write goes to the next ring entry in
       order, and only to an entry that software has appended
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
       status write, at most three reported by ``o_jobs`` and at most three
       with the sequencer
     - ``bnt_cmd_queue``, ring of 5
     - bounded, depth 28
     - smtbmc bitwuzla
     - ``cmdq_in_flight``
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
   * - output bound ``o_c < MODULUS``
     - ``bnt_mont_mul``, ``FIELD_W`` 16, ``MODULUS`` 0x3001
     - bounded, depth 37, not closed
     - smtbmc bitwuzla
     - ``mul_bound``
   * - identity ``o_c * 2^16 == a * b mod MODULUS`` and the output valid
       ``MUL_LATENCY`` cycles after the input valid
     - ``bnt_mont_mul``, ``FIELD_W`` 16
     - bounded, depth 37, not closed
     - smtbmc bitwuzla
     - ``mul_identity``, ``mul_latency``
   * - reduction stage alone
     - ``bnt_mul_reduce``, ``FIELD_W`` 16
     - bounded, depth 8
     - smtbmc bitwuzla
     - none

The multiplier depth of 37 is ``MUL_LATENCY`` plus three, so operands
entering in the first cycles after reset reach the output inside the bound.
That proof has not closed yet (see known issues).
In the command queue harness a fourth job in flight first becomes possible
at step 25 (found with the deliberate bug below), so the bound of 28 covers
states with three jobs in flight but only a few cycles of them.

Environments
------------

Each harness gives the unit a legal environment by construction, so the
proofs use no assumptions.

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
any order, with the ring index in the result's index field. ``i_enable`` and
``i_abort`` are free, and status writes always end with OKAY.

The sequencer receives resident jobs of every kind with free wait masks.
The ``owners`` task gives slots in job order, as the command queue hands
them out, and the ``any_slot`` task lets a job take any free slot. Table
builds, loads, computes and stores end in any order, each exactly once. A
store ends only after its buffer has been read, and table builds and loads
may report a bad root or an AXI error. ``i_abort`` is free. A buffer is
held from the request that first writes it until the store has read it (a
scratchpad buffer) or the job's compute is done (a twiddle buffer), or until
the job fails early or is flushed.

Running
-------

``make formal`` runs every proof except those listed in ``FORMAL_KNOWN``,
and fails on a failed or undecided proof and on any tool error. A proof
still running after ``FORMAL_TIMEOUT`` seconds (1,800 by default) is
stopped and fails. With ``make -j8 formal`` on an 8-core machine every
proof finished within 5 minutes, the longest being ``seq.owners`` at 288
seconds.

The proofs in ``FORMAL_KNOWN`` (``mul.full``) are not decided within their
limit, so they are left out of CI and run before a release by
``make formal-release``. There each runs with a limit of
``FORMAL_KNOWN_TIMEOUT`` seconds (300), its result is printed, and a
failure does not fail the target.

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
     - ``cmdq_order``
     - ``cmdq_order`` fails at step 12
   * - ``bnt_cmd_queue``
     - fetch allowed with three jobs in flight
     - ``cmdq_in_flight``
     - ``cmdq_in_flight`` fails at step 25
   * - ``bnt_seq``
     - load issued without checking that the next scratchpad buffer is free
     - ``seq_sp_take``, ``seq_sp_compute``, ``seq_sp_store``
     - ``seq_scratchpad`` fails at step 12
   * - ``bnt_mont_mul``
     - final subtraction of the reduction removed
     - ``mul_bound``
     - not run

Known issues
------------

* The sequencer harness hands the sequencer resident jobs only, so the
  four-step controller inside ``bnt_seq`` has no proof. Its ordering and
  buffer rules are checked by the assertions of ``bnt_seq_fourstep`` in
  every top-level case.

* The multiplier proof (``mul.full``) does not close. At a latency of 23
  cycles, steps up to 23 passed in under a minute, but step 24, the first
  with a valid output, was still undecided after 19 minutes in a
  stand-alone run, because the solver has to show that the Karatsuba
  product equals the product. The latency is now 34 and the first valid
  output comes at step 35, which has not been run stand-alone. The task is
  listed in ``FORMAL_KNOWN``, so ``make formal-release`` reports it as a
  known failure. The reduction stage alone (``mul.reduce``) passes, and the
  multiplier's twins pass in simulation.

* ``bnt_fifo`` at ``DEPTH`` 16, the depth used for write bursts, is not
  proved. The unbounded proof did not finish in 10 minutes and a bounded
  proof stalled at step 19, so this build runs in simulation only.
* Status write errors and ``i_ring_reset`` are outside the command queue
  environment, because a failed status write makes its job run again and
  write its status a second time.
