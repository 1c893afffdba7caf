Bandoneon-NTT interface specification
=====================================

Bandoneon-NTT computes number-theoretic transforms over a prime field of
``FIELD_W`` bits. Software places job descriptors in a ring in memory and
writes the ring head through APB registers. The block fetches each
descriptor over its AXI4 master, reads the source vector, transforms it in
an on-chip scratchpad with ``LANES`` butterfly lanes, writes the result and
then writes a status word back into the descriptor. A level interrupt
reports completions and errors.

The block has one clock (``i_clk``) and one synchronous active-low reset
(``i_rst_n``). Every port is sampled and driven on the rising edge of
``i_clk``.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Default
     - Meaning
   * - ``LANES``
     - 1, 2, 4
     - 4
     - butterfly lanes
   * - ``LOG_ONCHIP``
     - 4 to 12
     - 12
     - log2 of the elements held by one scratchpad buffer
   * - ``FIELD_W``
     - 16 to 256, multiple of 8
     - 256
     - field width, the Montgomery radix is R = 2^FIELD_W
   * - ``MODULUS``
     - odd prime below 2^(FIELD_W-1)
     - P below
     - field modulus

The default modulus is the BLS12-381 scalar field order
P = ``0x73eda753299d7d483339d80809a1d80553bda402fffe5bfeffffffff00000001``.
The smaller builds used in verification take the following primes.

.. list-table::
   :header-rows: 1

   * - ``FIELD_W``
     - ``MODULUS``
     - Two-adicity of MODULUS-1
   * - 16
     - ``0x3001`` (3 x 2^12 + 1)
     - 12
   * - 32
     - ``0x7f000001`` (127 x 2^24 + 1)
     - 24
   * - 64
     - ``0x7ffffff900000001`` (2147483641 x 2^32 + 1)
     - 32
   * - 256
     - P
     - 32

The largest transform of a build is 2^MAX_LOG_N points, where MAX_LOG_N is
the smallest of 24, the two-adicity of MODULUS-1 and 3 x LOG_ONCHIP - 6.
Transforms of up to 2^LOG_ONCHIP points are resident, and larger ones are
four-step transforms through memory. Each build reports MAX_LOG_N in the
``CAPS`` register, and software must take the limit from there.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - clock
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_psel``
     - in
     - 1
     - APB select
   * - ``i_penable``
     - in
     - 1
     - APB enable
   * - ``i_pwrite``
     - in
     - 1
     - APB write
   * - ``i_paddr``
     - in
     - 12
     - APB byte address, bits 1:0 ignored
   * - ``i_pwdata``
     - in
     - 32
     - APB write data
   * - ``o_prdata``
     - out
     - 32
     - APB read data
   * - ``o_pready``
     - out
     - 1
     - APB ready
   * - ``o_pslverr``
     - out
     - 1
     - APB error, asserted for an unmapped offset
   * - ``o_axi_awid``, ``o_axi_arid``
     - out
     - 5
     - write and read IDs
   * - ``o_axi_awaddr``, ``o_axi_araddr``
     - out
     - 64
     - byte addresses
   * - ``o_axi_awlen``, ``o_axi_arlen``
     - out
     - 8
     - beats minus one
   * - ``o_axi_awsize``, ``o_axi_arsize``
     - out
     - 3
     - always 6 (64 bytes)
   * - ``o_axi_awburst``, ``o_axi_arburst``
     - out
     - 2
     - always INCR
   * - ``o_axi_awvalid``, ``i_axi_awready``
     - out, in
     - 1
     - write address handshake
   * - ``o_axi_wdata``
     - out
     - 512
     - write data
   * - ``o_axi_wstrb``
     - out
     - 64
     - write byte strobes
   * - ``o_axi_wlast``
     - out
     - 1
     - last beat of a write burst
   * - ``o_axi_wvalid``, ``i_axi_wready``
     - out, in
     - 1
     - write data handshake
   * - ``i_axi_bid``
     - in
     - 5
     - write response ID
   * - ``i_axi_bresp``
     - in
     - 2
     - write response
   * - ``i_axi_bvalid``, ``o_axi_bready``
     - in, out
     - 1
     - write response handshake
   * - ``o_axi_arvalid``, ``i_axi_arready``
     - out, in
     - 1
     - read address handshake
   * - ``i_axi_rid``
     - in
     - 5
     - read data ID
   * - ``i_axi_rdata``
     - in
     - 512
     - read data
   * - ``i_axi_rresp``
     - in
     - 2
     - read response
   * - ``i_axi_rlast``
     - in
     - 1
     - last beat of a read burst
   * - ``i_axi_rvalid``, ``o_axi_rready``
     - in, out
     - 1
     - read data handshake
   * - ``o_irq``
     - out
     - 1
     - interrupt, active high level

The AXI4 signals not listed (lock, cache, protection, QoS, region, user)
are not present. The interconnect ties them to their default values.

Reset
-----

While ``i_rst_n`` is low the block accepts no transfer on any port. It
drives ``o_pready``, ``o_axi_arvalid``, ``o_axi_awvalid``,
``o_axi_wvalid``, ``o_axi_rready``, ``o_axi_bready`` and ``o_irq`` low.
Reset returns every register to the value in the register table, empties
the queue and abandons every job and bus transaction. Scratchpad and
twiddle memory contents are not cleared, and nothing reads them before
they are written.

The AXI interconnect and the memory must be reset together with the block,
because responses to requests issued before the reset are not recognised.
An APB access that starts in the first cycle after ``i_rst_n`` rises
completes normally.

APB slave
---------

The slave follows the APB protocol with no wait states. Outside reset
``o_pready`` is high, so every access completes in its access phase. A
read returns the register's value in its access phase.
Reads of write-only bits and of reserved bits return zero, and writes to
read-only registers or reserved bits are ignored. An access to an offset
that is not in the table completes with ``o_pslverr`` high, reads zero and
writes nothing.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x424E5401
     - block identifier and version
   * - 0x004
     - ``CAPS``
     - RO
     - build
     - [7:0] LANES, [15:8] LOG_ONCHIP, [23:16] MAX_LOG_N
   * - 0x008
     - ``FIELD``
     - RO
     - build
     - [15:0] FIELD_W
   * - 0x010
     - ``CTRL``
     - RW
     - 0
     - [0] ENABLE, [1] ABORT (write 1, reads 0)
   * - 0x014
     - ``STATUS``
     - RO
     - 0
     - [0] BUSY, [1] QUEUE_ERROR, [6:4] JOBS (jobs in flight)
   * - 0x020
     - ``RING_BASE_LO``
     - RW
     - 0
     - ring base address bits 31:7, bits 6:0 read zero
   * - 0x024
     - ``RING_BASE_HI``
     - RW
     - 0
     - ring base address bits 63:32
   * - 0x028
     - ``RING_SIZE``
     - RW
     - 0
     - [15:0] entries in the ring
   * - 0x02C
     - ``RING_HEAD``
     - RW
     - 0
     - [15:0] producer index, written by software
   * - 0x030
     - ``RING_TAIL``
     - RO
     - 0
     - [15:0] index of the oldest descriptor without a written status
   * - 0x040
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] JOB_DONE, [1] JOB_ERROR, [2] QUEUE_ERROR
   * - 0x044
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [2:0] enables for the ``IRQ_STATUS`` bits
   * - 0x048
     - ``LAST_STATUS``
     - RO
     - 0
     - status word of the most recently completed job
   * - 0x04C
     - ``LAST_INDEX``
     - RO
     - 0
     - [15:0] ring index of that job
   * - 0x050
     - ``QERR_INFO``
     - RO
     - 0
     - [0] CHANNEL (0 descriptor fetch, 1 status write), [2:1] RESP,
       [31:16] ring index
   * - 0x054
     - ``QERR_ADDR_LO``
     - RO
     - 0
     - address of the failing burst, bits 31:0
   * - 0x058
     - ``QERR_ADDR_HI``
     - RO
     - 0
     - address of the failing burst, bits 63:32
   * - 0x060
     - ``PERF_CYCLES_LO``
     - RO
     - 0
     - cycles with ``STATUS.BUSY`` set, bits 31:0
   * - 0x064
     - ``PERF_CYCLES_HI``
     - RO
     - 0
     - bits 63:32
   * - 0x068
     - ``PERF_LANE_OPS_LO``
     - RO
     - 0
     - lane issue slots used, bits 31:0
   * - 0x06C
     - ``PERF_LANE_OPS_HI``
     - RO
     - 0
     - bits 63:32
   * - 0x070
     - ``PERF_JOBS``
     - RO
     - 0
     - jobs completed
   * - 0x074
     - ``PERF_CTRL``
     - WO
     - 0
     - [0] CLEAR, write 1 to zero every performance counter
   * - 0x078
     - ``PERF_SCALE_OPS_LO``
     - RO
     - 0
     - lane issue slots used by scale and pointwise products, bits 31:0
   * - 0x07C
     - ``PERF_SCALE_OPS_HI``
     - RO
     - 0
     - bits 63:32
   * - 0x080
     - ``PERF_STALL_AR_LO``
     - RO
     - 0
     - cycles with ``o_axi_arvalid`` high and ``i_axi_arready`` low, bits 31:0
   * - 0x084
     - ``PERF_STALL_AR_HI``
     - RO
     - 0
     - bits 63:32
   * - 0x088
     - ``PERF_STALL_R_LO``
     - RO
     - 0
     - cycles with ``i_axi_rvalid`` high and ``o_axi_rready`` low, bits 31:0
   * - 0x08C
     - ``PERF_STALL_R_HI``
     - RO
     - 0
     - bits 63:32
   * - 0x090
     - ``PERF_STALL_AW_LO``
     - RO
     - 0
     - cycles with ``o_axi_awvalid`` high and ``i_axi_awready`` low, bits 31:0
   * - 0x094
     - ``PERF_STALL_AW_HI``
     - RO
     - 0
     - bits 63:32
   * - 0x098
     - ``PERF_STALL_W_LO``
     - RO
     - 0
     - cycles with ``o_axi_wvalid`` high and ``i_axi_wready`` low, bits 31:0
   * - 0x09C
     - ``PERF_STALL_W_HI``
     - RO
     - 0
     - bits 63:32
   * - 0x0A0
     - ``PERF_STALL_B_LO``
     - RO
     - 0
     - cycles with ``i_axi_bvalid`` high and ``o_axi_bready`` low, bits 31:0
   * - 0x0A4
     - ``PERF_STALL_B_HI``
     - RO
     - 0
     - bits 63:32

``STATUS.BUSY`` is set while any job is in flight or a status write is
outstanding. ``STATUS.QUEUE_ERROR`` is set by a queue error and cleared
when software writes ``CTRL.ENABLE`` to 1.

Events at the ports show in the registers in the cycles below, counted
from the cycle of the event (cycle 0). A queue error after a failing
descriptor fetch takes effect at the fetch's last beat, not at its first
beat with an error response.

.. list-table::
   :header-rows: 1

   * - Event
     - Registers
     - Cycle
   * - first cycle of a descriptor fetch on the read address channel
     - ``STATUS.BUSY``, ``STATUS.JOBS``
     - 0
   * - B response of a job's status write
     - ``RING_TAIL``, ``STATUS.BUSY``, ``STATUS.JOBS``
     - 2
   * - B response of a job's status write
     - ``LAST_STATUS``, ``LAST_INDEX``, ``PERF_JOBS``, ``IRQ_STATUS``,
       ``o_irq``
     - 3
   * - last beat of a failing descriptor fetch
     - ``STATUS.BUSY``, ``STATUS.JOBS``
     - 2
   * - last beat of a failing descriptor fetch, or B response of a
       failing status write
     - ``CTRL``, ``STATUS.QUEUE_ERROR``, ``QERR_INFO``, ``QERR_ADDR``,
       ``IRQ_STATUS``, ``o_irq``
     - 3

A ``RING_HEAD`` write that queues a job to an idle, enabled block starts
its descriptor fetch on the read address channel in the third cycle after
the write's access phase, unless a read request already holds the channel.
Each cycle with ``STATUS.BUSY`` set is added to ``PERF_CYCLES`` one cycle
later.

``RING_BASE_LO``, ``RING_BASE_HI`` and ``RING_SIZE`` can be written only
while ``CTRL.ENABLE`` is 0 and ``STATUS.BUSY`` is 0. Other writes to them
are ignored. A write to ``RING_SIZE`` also sets ``RING_HEAD``,
``RING_TAIL`` and the internal fetch index to 0. A write to
``RING_HEAD`` with a value not below ``RING_SIZE`` is ignored.

Every performance counter wraps. ``PERF_JOBS`` is 32 bits wide and the
others are 64 bits wide. The two halves are not read atomically, so
software reads HI, LO and HI again. A clear in the
same cycle as an increment leaves the counter at zero.
``PERF_LANE_OPS`` adds, in every cycle, the number of lanes that issue a
butterfly or a product, and ``PERF_SCALE_OPS`` the number of lanes that
issue a scale or pointwise product. Butterfly slots are the difference of
the two. The five ``PERF_STALL`` counters count, for each AXI channel, the
cycles in which the sender holds VALID high and the receiver holds READY
low, whatever the transfer. On AR, AW and W the interconnect stalls the
block, and on R and B the block stalls the interconnect. A stall cycle
reaches its counter one cycle later, and a clear also drops the stall
cycle in which it is written.

A C header with these offsets and fields is in ``sw/bnt_regs.h``.

Descriptor ring
---------------

The ring is ``RING_SIZE`` descriptors of 128 bytes each, starting at the
128-byte aligned ``RING_BASE``. Descriptor ``i`` is at
``RING_BASE + 128 * i``. Software owns the entries from ``RING_HEAD`` up to
but not including ``RING_TAIL`` (modulo ``RING_SIZE``), and the block owns
the entries from ``RING_TAIL`` up to ``RING_HEAD``. The ring is empty when
head equals tail, so it holds at most ``RING_SIZE - 1`` jobs. To queue a
job, software writes the descriptor with a status word of 0, then writes
``RING_HEAD`` to the next index. The block detects that a job has been
queued by comparing its fetch index with ``RING_HEAD``.

While ``CTRL.ENABLE`` is 1, the block fetches the descriptor at its fetch
index whenever the ring is not empty at that index and fewer than three
jobs are in flight. Descriptors are fetched one at a time. A job is in
flight from the first cycle in which its descriptor fetch is on the read
address channel (``o_axi_arvalid`` high with ARID 31) until the OKAY B
response of its status write, or until the last beat of its descriptor
fetch if that fetch fails. ``STATUS.JOBS`` and ``STATUS.BUSY`` count it
from that first cycle until the second cycle after that response or beat,
when it leaves them.

Clearing ``CTRL.ENABLE`` stops further fetches, and the jobs in flight
complete normally. A descriptor fetch can still start on the read address
channel in the cycle after the APB access that clears ``CTRL.ENABLE`` or
writes ``CTRL.ABORT``, and no fetch starts later. A fetch that has started
stays on the channel until ``i_axi_arready``, like every read request.
Such a job is in flight, and after an abort it may end as ABORTED. Every
later job stays queued and runs normally when software sets
``CTRL.ENABLE`` again.

Descriptor format
-----------------

Every multi-byte field is little-endian.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Description
   * - 0 to 3
     - ``CTRL``
     - [1:0] OPCODE (0 forward, 1 inverse, 2 pointwise, 3 reserved),
       [2] COSET, [3] LAYOUT (0 natural, 1 bit-reversed), [8:4] LOG_N,
       [9] IRQ, other bits reserved and ignored
   * - 4 to 7
     - ``STATUS``
     - status word, written by the block
   * - 8 to 15
     - ``ERR_ADDR``
     - address of the failing burst for an AXI error, else 0, written by
       the block
   * - 16 to 23
     - ``SRC``
     - source address
   * - 24 to 31
     - ``DST``
     - destination address
   * - 32 to 39
     - ``SRC2``
     - second source address (pointwise only)
   * - 40 to 63
     - reserved
     - ignored
   * - 64 to 95
     - ``ROOT``
     - root of unity in Montgomery form
   * - 96 to 127
     - ``COSET_GEN``
     - coset generator in Montgomery form

A vector of N = 2^LOG_N elements occupies N consecutive 32-byte slots.
Element ``i`` is at byte ``32 * i`` from the vector's address, as a
little-endian integer, so one 64-byte beat carries elements 2j and 2j+1.
The bits of a slot at and above ``FIELD_W`` must be zero on input and are
written as zero on output.

Arithmetic
----------

The block works on integers modulo ``MODULUS`` (written p below) and never
converts between representations. ``ROOT`` and ``COSET_GEN`` hold a
field element ``x`` as the Montgomery form ``x * R mod p``. Data vectors
may be held in either form, and the result is in the same form as the
input. Let ``w`` be the element whose Montgomery form is ``ROOT`` and
``g`` the element whose Montgomery form is ``COSET_GEN``, and let
``rev(k)`` reverse the LOG_N bits of ``k``.

.. list-table::
   :header-rows: 1

   * - Job
     - Result
   * - forward
     - ``X[k] = sum over i of x[i] * g^i * w^(i*k)``, with ``g = 1`` when
       COSET is 0
   * - inverse
     - ``x[i] = N^-1 * g^i * sum over k of X[k] * w^(i*k)``, with
       ``g = 1`` when COSET is 0
   * - pointwise
     - ``z[i] = x[i] * y[i] * R^-1 mod p`` (the Montgomery product), with
       ``x`` at ``SRC`` and ``y`` at ``SRC2``

For an inverse job software supplies the inverse root and the inverse
coset generator, so an inverse job with the inverse root and generator of a
forward job returns the input of the forward job. The block never inverts a
field element. N^-1 is built into the block.

The layout selects the order of the transform side of the data.

.. list-table::
   :header-rows: 1

   * - Job
     - LAYOUT 0
     - LAYOUT 1
   * - forward
     - input natural, ``X[k]`` written at element k
     - input natural, ``X[k]`` written at element rev(k)
   * - inverse
     - ``X[k]`` read from element k, output natural
     - ``X[k]`` read from element rev(k), output natural
   * - pointwise
     - no effect
     - no effect

The root must be a primitive N-th root of unity. The block checks that
``ROOT`` is below p and that w^(N/2) = -1, which it tests by comparing the
Montgomery form of w^(N/2) with ``p - (R mod p)``. For N = 2 this means
``ROOT`` must equal ``p - (R mod p)``. Pointwise jobs do not use
``ROOT`` or ``COSET_GEN`` and do not check them.

Job outcomes
------------

The block writes the status word when a job ends. Its fields are as
follows.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 3:0
     - CODE
     - outcome, table below
   * - 4
     - CHANNEL
     - AXI error only: 0 read, 1 write
   * - 6:5
     - RESP
     - AXI error only: 2 SLVERR, 3 DECERR
   * - 7
     - reserved
     - 0
   * - 31:8
     - INDEX
     - non-canonical only: index of the lowest offending element

Fields that do not apply to the outcome are 0. ``ERR_ADDR`` is written
together with the status word.

.. list-table::
   :header-rows: 1

   * - CODE
     - Outcome
     - Cause
     - Destination
   * - 1
     - DONE
     - normal completion
     - result
   * - 2
     - BAD_ROOT
     - ``ROOT`` not below p (bits at or above ``FIELD_W`` count), or
       w^(N/2) is not -1
     - untouched
   * - 3
     - NON_CANONICAL
     - a source element not below p, or nonzero above ``FIELD_W``
     - untouched for resident and single-chunk pointwise jobs, undefined
       for larger ones
   * - 4
     - AXI_ERROR
     - SLVERR or DECERR on one of the job's data bursts
     - untouched after a read error of a resident job, else undefined
   * - 5
     - ABORTED
     - ``CTRL.ABORT``
     - undefined
   * - 6
     - BAD_DESC
     - a descriptor rule below is broken
     - untouched

When several causes apply, the job reports the first of BAD_DESC,
BAD_ROOT, AXI_ERROR, NON_CANONICAL in that order. For NON_CANONICAL,
INDEX is the lowest offending element index over the whole source. For a
pointwise job both vectors are checked, and INDEX is the lowest index
``i`` at which ``x[i]`` or ``y[i]`` offends. For AXI_ERROR, ``ERR_ADDR``
is the start address of the job's burst whose error response arrived
first, and CHANNEL and RESP are that burst's. A read and a write error
response of one job that are taken at the ports in the same cycle count
as the read first. Where bursts are split is free, so the burst may start
below the failing beat.

A descriptor is bad, and the job moves no data, when any of the following
holds.

- OPCODE is 3.
- LOG_N is 0 or above ``CAPS.MAX_LOG_N``.
- ``SRC`` or ``DST``, or ``SRC2`` of a pointwise job, is not 64-byte
  aligned, or, for a transform above 2^LOG_ONCHIP points, not 256-byte
  aligned.
- COSET is 1 on a forward or inverse job and ``COSET_GEN`` is not below p
  (bits at or above ``FIELD_W`` count).
- A job that is not resident (a transform above 2^LOG_ONCHIP points, or a
  pointwise job above 2^LOG_ONCHIP elements) has a source or second source
  range that overlaps its destination range while the two start addresses
  differ.

Ordering between jobs
---------------------

Jobs complete, and their status words are written, strictly in ring order.
A job's status is written only after every data write of the job has its
B response. ``RING_TAIL`` advances past a job when its status write has an
OKAY response.

The block may start reading the source of a job while earlier jobs are
still running, within the following limits (the range of a vector is its
address up to its address plus 32 x N bytes).

- A job whose source range, or second source range, overlaps the
  destination range of an earlier job in flight issues no read of that
  source until every data write of the earlier job has its B response.
  Such a job therefore reads the earlier job's result.
- A job whose destination range overlaps the destination range of an
  earlier job in flight issues no data write until every data write of the
  earlier job has its B response. The later job's data is what remains.
- Within one resident job the source and destination may overlap in any
  way, because the whole source is read before the first write.

Apart from these rules the order of reads and writes of different jobs is
free. Descriptors must not overlap any job's data, and a descriptor must
not be changed while the block owns it. The result is undefined otherwise.

Abort and queue errors
----------------------

Writing 1 to ``CTRL.ABORT`` clears ``CTRL.ENABLE`` in the same cycle and
ends every job in flight. A write with both bits set leaves ``CTRL.ENABLE``
at 0 and, like every write of ``CTRL.ENABLE`` as 1, clears
``STATUS.QUEUE_ERROR``. Each of them ends either with the status it
would have had or with ABORTED, and its status is written in ring order. A job
that ends as ABORTED may have written any part of its destination. The
next job starts when software sets ``CTRL.ENABLE`` again.

On a queue error the block clears ``CTRL.ENABLE``, sets
``STATUS.QUEUE_ERROR`` and ``IRQ_STATUS.QUEUE_ERROR``, and records the
channel, the response, the ring index and the burst address in
``QERR_INFO`` and ``QERR_ADDR``.

A descriptor fetch that returns SLVERR or DECERR is a queue error. The
block stops fetching, the jobs fetched before it complete normally, and
``RING_TAIL`` stops at the failing descriptor. When software sets
``CTRL.ENABLE`` again the block fetches from ``RING_TAIL``. If
``CTRL.ENABLE`` is set again while jobs fetched before the failing
descriptor are in flight, fetching resumes at ``RING_TAIL`` once they
have completed.

A status write that returns SLVERR or DECERR is also a queue error. The
job keeps its outcome, and the block writes no further status words. The
other jobs in flight finish their work and keep their outcomes as well.
All of these jobs stay in flight, so ``STATUS.BUSY`` and ``STATUS.JOBS``
keep counting them, ``RING_TAIL`` stays at the job whose status write
failed, and none of them sets ``IRQ_STATUS.JOB_DONE`` or
``IRQ_STATUS.JOB_ERROR`` yet. When software sets ``CTRL.ENABLE`` again the
block writes the kept status words in ring order, starting with the one
that failed, and each job then completes like any other, with its
interrupt bit, ``RING_TAIL``, ``LAST_STATUS`` and ``PERF_JOBS``. A
descriptor fetch can still start on the read address channel up to the
third cycle after the B response of the failing status write. Its job is in
flight like the others and keeps its outcome. No later fetch starts before
the last kept status word has been written. No job runs twice, and an
abort changes no kept outcome. While status words are kept the ring
registers cannot be written, because ``STATUS.BUSY`` is set, so only a
reset discards them.

Interrupt
---------

``IRQ_STATUS.JOB_DONE`` is set when a job with the IRQ bit set completes
with DONE. ``IRQ_STATUS.JOB_ERROR`` is set when any job completes with
another outcome. ``IRQ_STATUS.QUEUE_ERROR`` is set on a queue error.
``o_irq`` is high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set.
When software clears a bit in the same cycle as the block sets it, the bit
stays set. ``LAST_STATUS``, ``LAST_INDEX`` and ``PERF_JOBS`` are updated
for every job that completes, one cycle after ``RING_TAIL`` (section
Registers).

Memory traffic
--------------

Every burst is INCR with a size of 64 bytes and 1 to 16 beats, starts at
a 64-byte aligned address and never crosses a 4 KiB boundary. The block
reads only the sources and descriptors of its jobs and the destinations of
four-step jobs, and writes only their destinations and the status words. Data reads use ARID 0 to 30, descriptor fetches
use ARID 31 as one two-beat burst, and at most 32 read bursts are
outstanding. Read data of different IDs may return in any order and
interleaved, and the block accepts them so. Write IDs carry no meaning,
and B responses of different IDs may return in any order. Data writes
have every byte strobe set. The status write is one single-beat burst to
the first 64 bytes of the descriptor with strobes on bytes 4 to 15 only.
The block may hold ``o_axi_rready`` and ``o_axi_bready`` low.

Transform sizes and layouts
---------------------------

Transforms up to 2^LOG_ONCHIP points are resident. A larger transform runs
as a four-step transform through memory in two passes up to
2^(2 x LOG_ONCHIP - 3) points and in three passes above that. The first
pass reads the source and writes the destination, and every later pass
reads and writes the destination in place, so the destination holds
intermediate values while the job runs. A pass starts only after every
write of the previous pass has its B response. Column passes move tiles of
eight adjacent elements (256 bytes, one four-beat burst) of every row at
the row pitch, and row passes move whole rows.

A four-step transform runs alone. It starts when every earlier job has
ended and every data write of those jobs has its B response, and the next
job starts only when the four-step transform has ended in the same way.
Status writes may still be outstanding at these points.

The passes keep the transform side bit-reversed. With LAYOUT 0 a
bit-reversal pass is added, after the last pass of a forward job and before
the first pass of an inverse job. It moves square groups of 2^T rows of
2^T adjacent elements at a pitch of N / 2^T elements, where T is 3 (256-byte
tiles) from LOG_ONCHIP 7 up, 2 at LOG_ONCHIP 5 and 6, and 1 at LOG_ONCHIP 4.
The group whose rows start at element 2^T x m is written to the group that
starts at element 2^T x rev(m), where rev reverses LOG_N - 2 x T bits, so
every element moves to its bit-reversed index. After a forward job the pass
reads and writes the destination in place. Before an inverse job it reads
the source and writes the destination, and the first transform pass then
reads the destination, so the source is read once in both layouts.

A coset transform above 2^LOG_ONCHIP points gives the results of the
arithmetic table. The coset factors are applied in the pass over the
longest stride, so the other passes are unchanged.

A pointwise job above 2^LOG_ONCHIP elements runs in chunks of 2^LOG_ONCHIP
elements, alone in the same way as a four-step transform. Chunk c reads
elements c x 2^LOG_ONCHIP up to (c + 1) x 2^LOG_ONCHIP - 1 of both sources
and writes the same elements of the destination, and chunks are read in
increasing order. The sources and the destination may be equal, because
each chunk is read before it is written.

When a four-step transform finds a non-canonical element in the pass that
reads its source, or a multi-chunk pointwise job in either source, it
stops computing and writing, reads the rest of the sources through the
check alone, and reports the lowest offending index over the whole
sources. An AXI error or an abort in any pass ends the job after every
outstanding transaction of it has completed, and the next job then runs
normally. A bad root ends the job before its first data write.

Performance
-----------

Lane utilization of a job is ``PERF_LANE_OPS`` divided by ``LANES`` times
the cycles from the job's descriptor fetch to its status write, measured
with the job alone in the engine. The job period of a stream of
back-to-back jobs is the number of cycles between the status writes of two
consecutive jobs, taken from the third job on. The targets assume a memory
that answers reads after 150 cycles and writes 20 cycles after the last W
beat, and that holds each of ``i_axi_arready``, ``i_axi_awready`` and
``i_axi_wready`` low, and ``i_axi_rvalid`` and ``i_axi_bvalid`` back, on a
random 20% of cycles.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
   * - job period, 2^12-point forward jobs, 4 lanes
     - at most 7,000 cycles
   * - lane utilization, 2^20-point four-step job, 4 lanes
     - at least 85%
   * - multiplier latency
     - at most 36 cycles
