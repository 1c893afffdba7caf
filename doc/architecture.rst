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
   * - ``bnt_top``
     - connection of the units, AXI valids and readies held low in reset,
       stall signals of each AXI channel for the counters
   * - ``bnt_csr``
     - APB slave, registers, interrupt, performance counters, AXI stall
       counters
   * - ``bnt_perf_counter``
     - 64-bit counter whose upper half takes a registered carry one cycle
       late, so software reads HI, LO and HI again
   * - ``bnt_cmd_queue``
     - descriptor fetch and validation, overlap masks, status write-back
       in ring order, ring tail
   * - ``bnt_seq``
     - job acceptance, choice between the resident and four-step
       controllers, request multiplexers, result register
   * - ``bnt_seq_first_error``
     - order of the first AXI error responses of each job across the read
       and write channels
   * - ``bnt_seq_resident``
     - phases of resident jobs (table build, load, compute, store) in job
       order, scratchpad and twiddle buffer ownership, write order between
       jobs, error priority, abort
   * - ``bnt_seq_fourstep``
     - passes of four-step transforms and chunked pointwise jobs, their
       twiddle tables, errors and drains
   * - ``bnt_seq_fourstep_batches``
     - load, compute and store issue of the batches of a pass, and the
       owners of the two scratchpad buffers
   * - ``bnt_seq_fourstep_req``
     - table, load, compute and store requests of a four-step pass from its
       geometry and batch numbers
   * - ``bnt_seq_bitrev``
     - bit-reversal pass of layout 0 jobs above 2^LOG_ONCHIP points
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
     - operand pipeline and multiplier shared by the table builds and the
       factor stream
   * - ``bnt_twiddle_schedule``
     - twiddle request, root check, and the ladder and copy schedule of the
       stage and factor tables
   * - ``bnt_twiddle_stream``
     - factor tables of four-step column batches, one batch ahead
   * - ``bnt_twiddle_ram``
     - two twiddle buffers of four banks, read steering and broadcast to
       the lanes
   * - ``bnt_ram_1r1w``
     - RAM wrapper, register-file macros for arrays over 4,096 bits
   * - ``bnt_fifo``
     - FIFO of any depth with empty and full flags
   * - ``bnt_prefix_adder``
     - Kogge-Stone prefix adder with carry in and out

Job flow
--------

The command queue fetches a descriptor while fewer than three jobs are in
flight, checks it and gives it a slot, which is its sequence number modulo
four. The ring index is not used as the slot, because with a ring size that
is not a multiple of four two jobs in flight could share it. A bad
descriptor is completed by the queue without reaching the sequencer. Every
other job is handed to the sequencer together with two slot masks.
``wait_load`` names the earlier jobs whose destination overlaps one of its
sources, and ``wait_store`` names those whose destination overlaps its own
destination. A masked job waits until all data writes of the earlier job
are acknowledged. When a job is accepted into a slot, that slot's bit is
cleared from every other job's masks, because the previous owner of the
slot has completed.

Status words are written one at a time, in ring order, for the oldest job
in flight. After a failed status write the queue keeps every entry and its
outcome and writes no status word until ``CTRL.ENABLE`` has been cleared
and set again. It then writes the kept words from the failed one on, and
fetches again only once no job is in flight, so no job runs twice. A fetch
is offered to the read DMA only while the queue is enabled, and a fetch
that the DMA has not yet taken is withdrawn when the enable falls, because
a data read waiting for AR ready can hold the read address register for
any number of cycles.

The sequencer handles jobs in order in each of its phases. Twiddle buffers
are claimed in job order, and a job claims all the buffers it needs at
once (one for a plain transform, two for a coset transform, one factor
buffer for a pointwise job), to avoid a later job holding a buffer that an
earlier one needs. A job releases its twiddle buffers when it ends, with
any status, after its table build and its lane reads have finished.

Scratchpad buffers alternate between accepted jobs. A buffer is free again
as soon as the store of its previous job has read it whole, which is
before the store's write responses return. The compute pass of a job
starts when its load and its table build have finished and the previous
compute pass has been issued. A job whose root check or load failed skips
the compute pass and the store. Its outcome is decided after both the
table build and the load have finished, by the outcome priority of the
interface specification (section Job outcomes).

The store is always in natural order, and the orders of the load and the
algorithm are chosen to make that possible.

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
are in distinct banks. The writes of the group return ``LANE_LATENCY``
cycles later in the same order and are in distinct banks as well. The two
elements of a DMA beat differ in one address bit, also for a bit-reversed
load, so DMA traffic does not conflict either.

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
multiplier. The tables of a 2^12-point job take 4,352 to 4,390 cycles, within
the 6,144 cycles of the butterflies of a 2^12-point job at four lanes (measured by
``make test-twiddle``). Entry ``e`` is placed in bank
``{e[2]^e[1], e[2]^e[0]}``. The lanes of an issue group then read distinct
banks, or the same entry, which is read once and broadcast. A factor table
holds one factor per scratchpad address.

RAMs
----

Every RAM is a ``bnt_ram_1r1w`` with one read and one write port and read
data one cycle after the read. An array over 4,096 bits is built from the
ASAP7 register-file macros in synthesis, and in simulation when
``BNT_RAM_MACROS`` is defined, with the macro models of ``dv/macros``.
Smaller arrays, and every array in other simulations, are behavioural. The
wrapper takes the deepest macro that the array fills (128 x 64, 64 x 64 or
32 x 46), places columns of macros across the width and rows down the
depth, and registers the read row to select the read data.

.. list-table::
   :header-rows: 1

   * - Array
     - Width x depth
     - Instances
   * - scratchpad bank
     - ``FIELD_W`` x 2^(LOG_ONCHIP - 3)
     - 16
   * - twiddle bank
     - ``FIELD_W`` x 2^(LOG_ONCHIP - 2)
     - 8
   * - factor stream powers
     - ``FIELD_W`` x 64
     - 1

A read and a write of one address in the same cycle give undefined read
data in the macros. The models return unknown data for such a read, and the
wrapper asserts that it does not occur.

Montgomery multiplier
---------------------

The multiplier computes Ma = A·B with three Karatsuba levels down to 27
leaf tiles, and Mb as the low half of Ma_lo·Q from the CSD digits of Q. One
tree then adds Ma_hi, the CSD rows of Mb·P above column ``FIELD_W`` and the
top columns of the low half with a rounding constant, and one conditional
subtraction of the modulus follows. Note that "How to optimize Montgomery
modular multiplication on FPGA" (section 2.2) ends its fourth step with a
reduction modulo P. The multiplier shifts by ``FIELD_W`` bits and subtracts
the modulus at most once instead, because for operands below P the shifted
sum is below 2P. The same RTL serves both engines. The NTT engine builds
it at 256 bits, and the MSM engine at 384 bits for the BLS12-381 base field
and at 64 bits for its test prime. ``MODULUS`` is ``MUL_MAX_W`` (384) bits
wide at every build, and Q, the CSD digits and every other constant are
computed from it by the package functions during elaboration.

.. list-table::
   :header-rows: 1

   * - Build
     - ``FIELD_W``
     - Leaf tiles
     - Rows of Mb (digits of Q)
     - Rows of Mb·P (digits of P)
     - ``LATENCY``
   * - NTT engine
     - 256
     - 35 x 35 bits
     - 53
     - 60
     - 34
   * - MSM engine
     - 384
     - 51 x 51 bits
     - 120
     - 111
     - 40
   * - MSM test prime 0x3fffffffffffffc7
     - 64
     - 11 x 11 bits
     - 15
     - 4
     - 40

Q at 384 bits has 121 CSD digits, and its digit at 2^384 falls outside the
low half, so Mb has 120 rows. The rounding argument needs the dropped
columns of all rows to sum to less than 2^FIELD_W. With at most 2^k rows
this holds when k columns below ``FIELD_W`` are kept, and k is 8 at every
build above (113 rows at 384 bits).

The operands are cut into eight digits of ``FIELD_W``/8 bits. A half sum of
the Karatsuba split is kept as the sum of its halves' digits, so no carry
crosses a digit, and the Karatsuba identity holds for halves of any size,
so the weights of the leaf products are those of the plain split. The
operand of a leaf tile is then the sum of the digits that its three levels
select, one digit for a leaf of low and high halves only and all eight for
the leaf of half sums at every level. It is at most ``FIELD_W``/8 + 3 bits
wide. Every leaf operand takes one stage of 3:2 compressors over eight
rows, in which the digits that the leaf does not take are zero, and one
carry-propagate add, so the three levels cost no more than one add.

Each leaf tile resolves its own product with a carry-propagate add before
the 125 signed leaf terms are recombined in one compressor tree, which
halves the rows of that tree. A pipeline stage holds four levels of 3:2
compressors or one chunk of a carry-propagate add. An add that takes one
stage is a single Kogge-Stone prefix adder of up to 64 bits. An add over
several stages (``bnt_mul_adder``) adds its first 16 bits directly in the
first stage and splits the rest evenly over the later stages. Each later
chunk is a carry-select add of blocks of at most 16 bits. The block sums
with a carry in of zero and of one are computed by prefix adders and
registered one stage ahead, so the chunk's own stage only selects them
with the incoming carry. An add takes one stage for every 64 bits, and the
leaf operand and leaf product adds one for every 48 bits. Synthesis trades
the spare time of a prefix adder for area and builds adds that nearly fill
a stage as carry chains. Without the register between the block sums and
the select, it builds a 64-bit chunk as one ripple of full adders, also
when the chunk is written as a one-stage carry-select add.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles at 256 bits
     - Cycles at 384 bits
   * - operand registers
     - 1
     - 1
   * - leaf operands (compressors, add)
     - 1 + 1
     - 1 + 2
   * - leaf tiles (tree, add)
     - 2 + 2
     - 3 + 3
   * - product tree and add of the low half
     - 3 + 4
     - 3 + 6
   * - Mb (tree, add)
     - 3 + 4
     - 3 + 6
   * - reduction tree, add and trial subtraction, select
     - 3 + 5 + 1
     - 3 + 7 + 1
   * - total
     - 30
     - 39

The output is padded to ``LATENCY`` cycles, and elaboration fails when the
core needs more. ``LATENCY`` defaults to ``MUL_LATENCY`` (34), which every
unit of the NTT engine uses at every field width, and the MSM engine sets
it to 40.

The lane registers its operands from the scratchpad, and its modular add
and subtract run in six chunks of about 43 bits with a final select stage.
A lane takes 49 cycles from operands to results (``LANE_LATENCY``).

Four-step transforms
--------------------

A transform above 2^LOG_ONCHIP points runs in passes through memory. With
C = LOG_ONCHIP - 3, the element index is split into axes. A job of up to
2^(2 x LOG_ONCHIP - 3) points has two passes, a column axis of 2^C
elements at a stride of N / 2^C and a row axis of N / 2^C contiguous
elements. A larger job has three passes, two column axes of 2^C elements
at strides N / 2^C and N / 2^(2C), and rows of N / 2^(2C) elements. A row
holds from 16 to 2^LOG_ONCHIP elements.

A forward job runs the axes in order, each pass with DIF, so every pass
takes natural input and leaves its axis bit-reversed. The result is
X[k] at element rev(k), which is layout 1. An inverse job runs the axes
in reverse order, each pass with DIT, which is the transpose of the
forward job. No pass permutes addresses in the scratchpad. The first
pass reads the source and writes the destination, and the later passes
read and write the destination in place. A pass starts only when every
write of the previous pass has its B response.

Every pass has N / 2^LOG_ONCHIP batches of one buffer each.

.. list-table::
   :header-rows: 1

   * - Pass
     - Batch
     - Memory transfer
     - Scratchpad address
   * - column, stride 2^s
     - eight adjacent columns, 2^C elements each
     - 2^C bursts of four beats (256 bytes), one per row, at a pitch of
       2^s elements
     - element j of row r at (j << C) | r
   * - row
     - 2^LOG_ONCHIP / row length whole rows
     - one linear block of 2^LOG_ONCHIP elements
     - the offset in the block

The lanes run the stages of the axis transform on every transform of the
buffer (``log_m`` stages on 2^(LOG_ONCHIP - log_m) transforms), with the
stage tables of the axis root w^(N / 2^log_m). The table request of a
pass carries ``log_m`` and the number of squares (``pre_squares``), and the
twiddle unit squares the job root down to the axis root before it builds
the tables, so the root check of every pass compares w^(N/2) with -1. A
table request has at most 2^LOG_ONCHIP entries, which the twiddle unit
asserts.

The inter-pass twiddles are applied in the column passes, after the stages
of a forward job (post-scale) and before the stages of an inverse job
(pre-scale). The factor of scratchpad address {t, e} (t the column in the
batch, e the row) in batch b of a column pass at stride 2^s is

   f = F x W^((J0 + t) x rev(e)),   J0 = 8 x (b mod 2^(s-3)),

with W = w for the first axis and W = w^(2^C) for the second axis of a
three-pass job, and rev over C bits. F is the Montgomery form of N^-1 in
the first-axis pass of an inverse job and one otherwise, so N^-1 is
applied once. Row passes carry no scale.

The two scratchpad buffers alternate between batches. A batch loads as
soon as its buffer has been read by the store of the batch two before,
computes when its load and the pass's stage tables are done, and stores
when its compute is done, so the load of batch b+1 and the store of batch
b-1 run under the compute of batch b. The stage tables of the next pass
are built once the last compute of the current pass has finished.

The twiddle unit generates the factor table of batch b+1 while batch b
computes. The stage tables sit in one twiddle buffer and the factor table
in the other. The table of a batch is written only after the address
generator has reported that the scale pass of the previous batch has read
the whole table, and a scale pass starts only when the twiddle unit
reports its table complete. Each table holds eight transforms of 2^C
entries. Their roots W^(J0 + t) step by W^8 from batch to batch and are
reset to W^t where J0 returns to zero. Each transform's entries come from a
doubling ladder, with the rounds of the eight transforms interleaved so
that the multiplier issues one product per cycle.

A four-step job runs alone and owns both scratchpad buffers and both
twiddle buffers. A bad root ends it before any compute or store. A
non-canonical element in the first pass stops computes and stores, and the
rest of the source is read through the check alone, so the lowest index of
the whole source is reported. An AXI error or an abort stops the issue of
new transfers, lets the compute in progress finish, cancels the factor
stream and waits for every outstanding transfer before the job ends.

Natural layout
~~~~~~~~~~~~~~

Layout 0 adds a bit-reversal pass, after the last pass of a forward job
and before the first pass of an inverse job (``bnt_seq_bitrev``). Split
an element index into h (the top T bits), m (the middle LOG_N - 2T bits)
and l (the low T bits). The reversed index is rev(l), rev(m), rev(h), so
the 2^(2T) elements that share m, which are 2^T whole tiles of 2^T
elements at a pitch of N / 2^T, all go to the group rev(m), and the
element in row h and column l of one group goes to row rev(l) and column
rev(h) of the other. T is 3 (256-byte tiles) from LOG_ONCHIP 7 up, so
that two groups fit one buffer, and 2 and 1 below.

A group is loaded with the usual tile addressing (column j of row r at
{j, r}) into a slot of a scratchpad buffer and stored with the
transposed, reversed addressing {rev(r), rev(j)}, so the exchange costs no
compute. A group and its partner rev(m) always travel in the same batch.
The pass scans m upwards, skips each m above its reverse, and fills a
buffer with such pairs. A batch is stored only after every group of it
has been loaded, so the pass works in place. The buffers alternate as in
the other passes, and the store side replays the load side's scan.

After a forward job the pass reads and writes the destination. Before an
inverse job it reads the source through the non-canonical check and
writes the destination, and the first transform pass then reads the
destination. It starts only after the first pass's root check has
passed, so a bad root still ends the job before any write.

Coset transforms
~~~~~~~~~~~~~~~~

With i = i1 x N / 2^C + J, where i1 is the row and J the column of the
first axis, the coset factor g^i is G^i1 x g^J with G = g^(N / 2^C). The
factor g^J is constant down a column of the first axis and the column
transform is linear, so g^J is folded into the inter-pass factors of that
pass. The factor stream starts column J at F x g^J instead of F. The
factor G^i1 depends on the row alone. It is applied by a scale pass of
its own from a table of 2^C entries that the twiddle unit builds beside
the pass's stage tables, at entries 2^(LOG_ONCHIP - 1) and up of the
stage buffer, so the table of every pass fits one buffer at every size
up to 2^MAX_LOG_N. A forward job applies the table before the first
axis's stages, and an inverse job after them, in its last pass. The
other passes are unchanged.

Chunked pointwise jobs
~~~~~~~~~~~~~~~~~~~~~~

A pointwise job above 2^LOG_ONCHIP elements runs alone in the four-step
controller as one pass of chunks. Chunk c loads its part of the first
source into scratchpad buffer c mod 2 and its part of the second source
into twiddle buffer c mod 2, runs one scale pass with the twiddle buffer
as factor table, and stores. Loads, computes and stores of neighbouring
chunks overlap as in the other passes, and a non-canonical element in
either source is handled as in the first pass of a transform.

AXI errors
----------

Each DMA keeps the first error response of every load or store, and the
transfer's done reports it with the start address of its burst. A job can
have several transfers in flight on both channels, and they complete in
request order, so the first transfer to complete with an error need not
hold the first error response of the job.

The order of arrival is therefore decided as the responses come in. Each
DMA sends the first error response of a transfer to
``bnt_seq_first_error`` with the transfer's slot, two cycles after the
response is taken at its port on both channels, so that the two channels
keep the order of the ports. The unit keeps one bit per slot, cleared when
a job is accepted into the slot, and marks the first event of each job
(the read, when a read and a write of one job arrive in the same cycle).
The mark is returned to the DMA in the same cycle and travels with the
transfer's done (``first_error``). The resident controller, the four-step
controller and the bit-reversal pass keep the error of the first done
that carries the mark, whatever the order of the dones. A job ends only
after every transfer in flight has completed, so the marked done always
arrives before the job's status is formed.

The write DMA takes the mark of a store whose last response arrived in
the two cycles before its done from the event register itself, because
its done pipeline is as short as the event pipeline. Assertions in both
DMAs (``error_before_done``) check that no event of a transfer is still
on its way when the transfer completes.
