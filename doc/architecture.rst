Bandoneon-NTT microarchitecture
===============================

The engine is built around two scratchpad buffers and a compute pipeline of
``LANES`` butterfly lanes. A job is loaded into one buffer by the read DMA,
transformed in place by the lanes under the address generator, and stored
from the same buffer by the write DMA. While one job computes in one
buffer, the previous job is stored from the other buffer and the next job
is then loaded into it. The twiddle unit builds the tables of the next job
on its own multiplier during the same time.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Function
   * - ``bnt_pkg``
     - widths, latencies, job and status types, constant functions for the
       Montgomery constants and the CSD digits
   * - ``bnt_csr``
     - APB slave, registers, interrupt, performance counters
   * - ``bnt_cmd_queue``
     - descriptor fetch and validation, overlap masks, status write-back
       in ring order, ring tail
   * - ``bnt_seq``
     - per-job phases (table build, load, compute, store), buffer and
       twiddle buffer ownership, error priority, abort
   * - ``bnt_dma_rd``
     - AXI read channels, tag table, canonical check, descriptor beats
   * - ``bnt_dma_wr``
     - AXI write channels, burst and response tracking, status beats
   * - ``bnt_spad``
     - two buffers of eight 1R1W banks with the XOR swizzle and crossbars
   * - ``bnt_agen``
     - compute schedule, issue groups, read-after-write interlock
   * - ``bnt_lane``
     - DIT, DIF and scale operations with one Montgomery multiplier
   * - ``bnt_mont_mul``
     - Montgomery multiplier, one product per cycle
   * - ``bnt_twiddle``
     - root check, stage and factor tables, twiddle RAM
   * - ``bnt_ram_1r1w``
     - RAM wrapper, behavioural in simulation and PDK macros in synthesis

Job flow
--------

The command queue fetches a descriptor while fewer than three jobs are in
flight, checks it and gives it a slot, which is its sequence number modulo
four. The ring index is not used, because with a ring size that is not a
multiple of four two jobs in flight could share it.
A bad descriptor is completed by the queue without reaching the sequencer.
Every other job is handed to the sequencer together with two slot masks.
``wait_load`` names the earlier jobs whose destination overlaps one of its
sources, and ``wait_store`` names those whose destination overlaps its own
destination. A masked job waits until the earlier job's data writes are
all acknowledged. When a job is accepted into a slot, that slot's bit is
cleared from every other job's masks, because the previous owner of the
slot has completed.

The sequencer handles jobs in order in each of its phases. Twiddle buffers
are claimed in job order, and a job claims every buffer it needs at once
(one for a plain transform, two for a coset transform, one factor buffer
for a pointwise job). This avoids a later job holding a buffer that an
earlier one needs. A job releases its twiddle buffers when it ends, with
any status, after its table build and its lane reads have finished.

Scratchpad buffers alternate between accepted jobs. A buffer is free again
as soon as the store of its previous job has read it whole, which is
before the store's write responses return. The compute pass of a job
starts when its load and its table build have finished and the previous
compute pass has been issued. A job whose root check or load failed skips
the compute pass and the store. Its outcome is decided after both the
table build and the load have finished, by the priority of the
specification.

The store is always in natural order. The orders of the load and the
algorithm are chosen to make that possible:

.. list-table::
   :header-rows: 1

   * - Job
     - Load
     - Algorithm
   * - forward, layout 1
     - natural
     - DIF
   * - forward, layout 0
     - bit-reversed
     - DIT
   * - inverse, layout 1
     - natural
     - DIT
   * - inverse, layout 0
     - bit-reversed
     - DIT

A forward coset job starts with a scale pass by g^i. An inverse job ends
with a scale pass by N^-1, or by N^-1 g^i for a coset job. The constants
N^-1 are the Montgomery forms of 2^-n and come from a table in the
package. A pointwise job loads its second source into a twiddle factor
buffer and runs one scale pass.

Scratchpad
----------

Each buffer has eight 1R1W banks of 2^(LOG_ONCHIP-3) words. Element address
``a`` is placed in the bank given by the XOR of the 3-bit groups of ``a``,
at row ``a >> 3``. Flipping address bit ``b`` flips bank bit ``b mod 3``.

A butterfly stage ``s`` pairs addresses that differ in bit ``s``. An issue
group of ``LANES`` butterflies adds the bits {0, 1, 2} without ``s mod 3``
(both of them for four lanes, the lower one for two lanes). The three bits
have distinct residues modulo 3, so the 2 x ``LANES`` elements of a group
are in distinct banks, and the writes of the group, which return
``LANE_LATENCY`` cycles later in the same order, are too. The two elements
of a DMA beat differ in one address bit, also for a bit-reversed load, so
DMA traffic never conflicts either.

Twiddle tables
--------------

A twiddle buffer has 2^LOG_ONCHIP entries in four banks. The table of
stage ``s`` holds w_s^j at entry 2^s + j for j below 2^s, where w_s has
order 2^(s+1). The largest table is built by a doubling ladder. Round
``m`` squares the current power, which gives the next round's power and,
in its last round, the value that the root check compares with -1, and
multiplies the entries already built by that power to fill the next 2^m
entries. From the fifth round on a round holds at least ``MUL_LATENCY``
independent products, so the multiplier takes one product per cycle. The
smaller tables are copies of every 2^k-th entry of the largest one,
multiplied by the Montgomery form of 1 so that every write comes from the
multiplier. The tables of a 2^12-point job take 4,269 cycles (measured by
``make test-twiddle``). Entry ``e``
is placed in bank ``{e[2]^e[1], e[2]^e[0]}``. The lanes of an issue group
then read distinct banks, or the same entry, which is read once and
broadcast. A factor table holds one factor per scratchpad address.

Montgomery multiplier
---------------------

The multiplier computes Ma = A·B with three Karatsuba levels down to 27
leaf tiles of 35 x 35 bits, Mb as the low half of Ma_lo·Q from the CSD
digits of Q, and the result from one tree that adds Ma_hi, the CSD rows of Mb·P above column ``FIELD_W`` and
the top columns of the low half with a rounding constant, followed by one
conditional subtraction of the modulus. The reference document "How to
optimize Montgomery modular multiplication on FPGA" (section 2.2) ends its
fourth step with a reduction modulo P. The multiplier instead shifts by
``FIELD_W`` exactly and subtracts the modulus at most once, which is the
correct form.

Each leaf tile resolves its own product with a carry-propagate add before
the 125 signed leaf terms are recombined in one compressor tree, which
halves the rows of that tree. A pipeline stage holds four levels of 3:2
compressors or one carry-propagate add of up to 136 bits, built as a
Kogge-Stone prefix adder because synthesis otherwise chains the carries.
The latency is 23 cycles at every field width, and narrow builds pad
their output to it.

Four-step transforms
--------------------

The four-step path is not part of this build, which rejects larger jobs as
bad descriptors (see the known issues in the README). Its plan is as
follows. Transforms above 2^LOG_ONCHIP points run in passes through memory: column
passes on 256-byte tiles of eight columns, an inter-pass twiddle scale,
and a row pass. Tables are built per pass. In the pass that applies the
column coset factors, the stage-table buffer holds only that pass's stage
tables and the coset table, which fits for every size up to 2^24. The
natural-order layout is produced by a bit-reversal pass that exchanges
groups of whole tiles through the scratchpad. A four-step or multi-chunk
pointwise job whose source partially overlaps its destination is a bad
descriptor, because later batches would read data already overwritten.
