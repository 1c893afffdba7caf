Bandoneon MSM engine interface specification
============================================

The MSM engine computes a multi-scalar multiplication on a short
Weierstrass curve y^2 = x^3 + b over a prime field of ``FIELD_W`` bits,
by default the BLS12-381 G1 curve. For N points P_i and N scalars s_i it
returns S = s_0 P_0 + s_1 P_1 + ... + s_(N-1) P_(N-1). Software places job
descriptors in a ring in memory and writes the ring head through APB
registers. The block fetches each descriptor over its AXI4 master, reads
the scalars and points, accumulates them with Pippenger's bucket method,
writes the result and then writes a status word back into the descriptor.
A level interrupt reports completions and errors.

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
   * - ``FIELD_W``
     - 64 to 384, multiple of 8
     - 384
     - base field width, the Montgomery radix is R = 2^FIELD_W
   * - ``MODULUS``
     - odd prime below 2^(FIELD_W-2)
     - q below
     - base field prime
   * - ``CURVE_B``
     - 1 to 16
     - 4
     - curve constant b, where x^3 + b has no root modulo ``MODULUS``
   * - ``SCALAR_MODULUS``
     - odd, 3 to 2^256 - 1
     - r below
     - every scalar must be below it
   * - ``WINDOW_BITS``
     - 4 to 12
     - 10
     - window width c
   * - ``WINDOWS_PER_PASS``
     - 1 to 4
     - 4
     - windows accumulated in one pass over the points (K)
   * - ``REDUCE_SEGMENTS``
     - power of 2, 1 to 32, at most 2^(WINDOW_BITS-1)
     - 16
     - independent running-sum chains of a window's reduction

A build with ``REDUCE_SEGMENTS`` above 2^(``WINDOW_BITS``-1) fails at
elaboration.

The default base field prime is
q = ``0x1a0111ea397fe69a4b1ba7b6434bacd764774b84f38512bf6730d2a0f6b0f6241eabfffeb153ffffb9feffffffffaaab``
(381 bits) and the default scalar modulus is the BLS12-381 group order
r = ``0x73eda753299d7d483339d80809a1d80553bda402fffe5bfeffffffff00000001``.
Narrow builds used in verification take ``FIELD_W`` 64 with the test
prime q_t = ``0x3fffffffffffffc7`` and ``CURVE_B`` 2, and a small odd
``SCALAR_MODULUS``. The block needs no group order and never checks that a
point lies on the curve.

Derived values:

- B is the bit length of ``SCALAR_MODULUS`` (255 for r).
- W = ceil((B + 1) / c) windows (26 at the defaults).
- M = 2^(c-1) buckets per window (512 at the defaults).
- ceil(W / K) passes (7 at the defaults).

Ports
-----

The ports are those of the NTT engine.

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
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1
     - APB select, enable and write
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
Reset returns every register to the value in the register table, abandons
the job in flight and every bus transaction, and clears the bucket state,
so the next job starts from empty buckets. RAM contents are not cleared,
and nothing reads them before they are written.

The AXI interconnect and the memory must be reset together with the block,
because responses to requests issued before the reset are not recognised.
An APB access that starts in the first cycle after ``i_rst_n`` rises
completes normally.

APB slave
---------

The slave follows the APB protocol with no wait states. Outside reset
``o_pready`` is high, so every access completes in its access phase. A read
returns the register's value at the end of its setup phase.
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
     - 0x424E4D01
     - block identifier and version
   * - 0x004
     - ``CAPS``
     - RO
     - build
     - [7:0] WINDOW_BITS, [15:8] WINDOWS_PER_PASS, [23:16] REDUCE_SEGMENTS,
       [31:24] W
   * - 0x008
     - ``FIELD``
     - RO
     - build
     - [15:0] FIELD_W, [23:16] CURVE_B
   * - 0x00C
     - ``SCALAR``
     - RO
     - build
     - [8:0] B, the bit length of ``SCALAR_MODULUS``
   * - 0x010
     - ``CTRL``
     - RW
     - 0
     - [0] ENABLE, [1] ABORT (write 1, reads 0)
   * - 0x014
     - ``STATUS``
     - RO
     - 0
     - [0] BUSY, [1] QUEUE_ERROR
   * - 0x020
     - ``RING_BASE_LO``
     - RW
     - 0
     - ring base address bits 31:6, bits 5:0 read zero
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
     - ``PERF_ADDS_LO``
     - RO
     - 0
     - point additions taken by the adder, bits 31:0
   * - 0x06C
     - ``PERF_ADDS_HI``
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
     - ``PERF_ACC_CYCLES_LO``
     - RO
     - 0
     - cycles spent accumulating, bits 31:0
   * - 0x07C
     - ``PERF_ACC_CYCLES_HI``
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
   * - 0x0A8
     - ``PERF_ACC_ADDS_LO``
     - RO
     - 0
     - bucket accumulations taken by the adder, bits 31:0
   * - 0x0AC
     - ``PERF_ACC_ADDS_HI``
     - RO
     - 0
     - bits 63:32
   * - 0x0B0
     - ``JERR_INFO``
     - RO
     - 0
     - [0] CHANNEL (0 read, 1 write), [2:1] RESP, [31:16] ring index
   * - 0x0B4
     - ``JERR_ADDR_LO``
     - RO
     - 0
     - start address of the failing data burst, bits 31:0
   * - 0x0B8
     - ``JERR_ADDR_HI``
     - RO
     - 0
     - bits 63:32
   * - 0x0C0
     - ``PERF_RETRIES_LO``
     - RO
     - 0
     - accumulations that waited for a busy bucket, bits 31:0
   * - 0x0C4
     - ``PERF_RETRIES_HI``
     - RO
     - 0
     - bits 63:32

``STATUS.BUSY`` is set while a job is in flight.
``STATUS.QUEUE_ERROR`` is set by a queue error and cleared when software
writes ``CTRL.ENABLE`` to 1.

``RING_BASE_LO``, ``RING_BASE_HI`` and ``RING_SIZE`` can be written only
while ``CTRL.ENABLE`` is 0 and ``STATUS.BUSY`` is 0. Other writes to them
are ignored. A write to ``RING_SIZE`` also sets ``RING_HEAD``,
``RING_TAIL`` and the internal fetch index to 0. A write to
``RING_HEAD`` with a value not below ``RING_SIZE`` is ignored.

``JERR_INFO`` and ``JERR_ADDR`` hold the failing burst of the most recent
job that ended with AXI_ERROR. They are written together with that job's
status word.

Every performance counter wraps. ``PERF_JOBS`` is 32 bits wide and the
others are 64 bits wide. The two halves are not read atomically, so
software reads HI, LO and HI again. A clear in the same cycle as an
increment leaves the counter at zero. ``PERF_ADDS`` counts every addition
that enters the point adder, of any kind. ``PERF_ACC_ADDS`` counts the
bucket accumulations among them, so a job that ends with DONE adds exactly
the number of nonzero digits (see Method) of its points that are not at
infinity, summed over all windows. ``PERF_ACC_CYCLES`` counts the cycles
from the start of each pass to the end of its drain, when the last
accumulation of the pass has been written to its bucket.
``PERF_RETRIES`` counts the accumulations that found their bucket busy and
were queued to be issued later. The five ``PERF_STALL`` counters count,
for each AXI channel, the cycles in which the sender holds VALID high and
the receiver holds READY low. A stall cycle or a retry reaches its counter
one cycle later, and a clear also drops the stall cycle or retry in which
it is written.

A C header with these offsets and fields is in ``sw/bnt_msm_regs.h``.

Descriptor ring
---------------

The ring is ``RING_SIZE`` descriptors of 64 bytes each, starting at the
64-byte aligned ``RING_BASE``. Descriptor ``i`` is at
``RING_BASE + 64 * i``. Software owns the entries from ``RING_HEAD`` up to
but not including ``RING_TAIL`` (modulo ``RING_SIZE``), and the block owns
the entries from ``RING_TAIL`` up to ``RING_HEAD``. The ring is empty when
head equals tail, so it holds at most ``RING_SIZE - 1`` jobs. To queue a
job, software writes the descriptor with a status word of 0, then writes
``RING_HEAD`` to the next index.

The block runs one job at a time. While ``CTRL.ENABLE`` is 1 and no job is
in flight, it fetches the descriptor at its fetch index whenever that
index differs from ``RING_HEAD``. A job is in flight from the first cycle
in which its descriptor fetch is on the read address channel
(``o_axi_arvalid`` high with ARID 31) until the fetch returns SLVERR or
DECERR or the job's status write returns OKAY.

Clearing ``CTRL.ENABLE`` stops further fetches, and the job in flight
completes normally. A descriptor fetch can still appear on the read
address channel in the cycle after the APB access that clears
``CTRL.ENABLE`` or writes ``CTRL.ABORT``, and never later. That job is in
flight, so an abort ends it like any other job in flight. The jobs behind
it stay queued and run when software sets ``CTRL.ENABLE`` again.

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
     - [7:0] OPCODE (1 is MSM, every other value is reserved), [8] IRQ,
       bits 31:9 reserved and zero
   * - 4 to 7
     - ``STATUS``
     - status word, written by the block
   * - 8 to 15
     - ``ERR_ADDR``
     - start address of the failing burst for AXI_ERROR, else 0, written
       by the block
   * - 16 to 19
     - ``ERR_INDEX``
     - [25:0] INDEX, [30] SCALAR, [31] POINT, for NON_CANONICAL, else 0,
       written by the block
   * - 20 to 23
     - ``N``
     - number of points, 1 to 2^26
   * - 24 to 31
     - ``POINTS``
     - address of point 0, 128-byte aligned
   * - 32 to 39
     - ``SCALARS``
     - address of scalar 0, 64-byte aligned
   * - 40 to 47
     - ``RESULT``
     - address of the result, 256-byte aligned
   * - 48 to 63
     - reserved
     - zero

A descriptor is bad, and the job moves no data, when OPCODE is not 1, a
reserved bit of ``CTRL`` or of bytes 48 to 63 is set, N is 0 or above
2^26, or an address is not aligned as the table says. The block does not
check ``STATUS``, ``ERR_ADDR`` and ``ERR_INDEX`` on input.

Memory formats
--------------

Every value is a little-endian integer. Coordinates are in Montgomery
form, so a coordinate x is held as x R mod q.

.. list-table::
   :header-rows: 1

   * - Item
     - Size
     - Layout
   * - point i
     - 128 bytes at ``POINTS + 128 i``
     - beat 0 holds x in bits ``FIELD_W``-1:0 and the infinity flag in bit
       384, beat 1 holds y in bits ``FIELD_W``-1:0, every other bit is zero
   * - scalar i
     - 32 bytes at ``SCALARS + 32 i``
     - integer below ``SCALAR_MODULUS``, in normal form
   * - result
     - 192 bytes at ``RESULT``
     - X, Y and Z of S in homogeneous projective coordinates
       (x = X/Z, y = Y/Z), each in bits ``FIELD_W``-1:0 of beats 0, 1 and
       2, every other bit zero

A point with the infinity flag set is the identity and must have
x = y = 0. Any other point must lie on the curve, which the block does not
check. Every result coordinate is canonical, below q. The identity is
returned with X = Z = 0 and Y nonzero. The projective representative of S depends
on the order in which additions meet, which depends on memory timing, so
results are compared projectively: (X1, Y1, Z1) equals (X2, Y2, Z2) when
X1 Z2 = X2 Z1 and Y1 Z2 = Y2 Z1 modulo q, and two identities (Z = 0)
are equal. Software converts to affine with one inversion.

Scalar i sits in the low half of a 64-byte beat when i is even. For odd N
the upper half of the last scalar beat is read and ignored.

Job outcomes
------------

The block writes the status word, ``ERR_ADDR`` and ``ERR_INDEX`` when a
job ends, in one write. The status word has the following fields.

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
   * - 31:7
     - reserved
     - 0

.. list-table::
   :header-rows: 1

   * - CODE
     - Outcome
     - Cause
     - Result in memory
   * - 1
     - DONE
     - normal completion
     - written
   * - 3
     - NON_CANONICAL
     - a scalar not below ``SCALAR_MODULUS``, a coordinate not below q, a
       nonzero bit outside the fields of the point format, or a point at
       infinity with a nonzero coordinate
     - untouched
   * - 4
     - AXI_ERROR
     - SLVERR or DECERR on one of the job's data bursts
     - untouched, except after an error on the result write itself, when
       it is undefined
   * - 5
     - ABORTED
     - ``CTRL.ABORT``
     - untouched when the abort comes before the result write starts,
       otherwise undefined
   * - 6
     - BAD_DESC
     - a descriptor rule is broken
     - untouched

Fields that do not apply to the outcome are 0. For NON_CANONICAL, INDEX is
the lowest index i at which point i or scalar i offends, POINT is set when
point i offends and SCALAR when scalar i offends (both may be set). For
AXI_ERROR, ``ERR_ADDR`` is the start address of the burst whose error
response was taken first, and CHANNEL and RESP are that burst's. Where
bursts are split is free, so the burst may start below the failing beat.
A job that has both a failing burst and a non-canonical item may end with
either outcome. The result is written only after the last pass, so a job
that ends with NON_CANONICAL or with a read error never touches it.

On an error or an abort the block stops issuing reads and additions,
accepts every outstanding R and B beat of the job, writes the status word
and goes on with the next descriptor.

Ordering
--------

A job's result write has its B response before the job's status is
written. ``RING_TAIL`` advances past a job when its status write has an
OKAY response, and ``LAST_STATUS``, ``LAST_INDEX`` and ``PERF_JOBS`` are
updated with it. The next descriptor is fetched after that. Descriptors
must not overlap any job's data, the result must not overlap the points,
scalars or descriptors, and a descriptor must not be changed while the
block owns it. The result is undefined otherwise.

Abort and queue errors
----------------------

Writing 1 to ``CTRL.ABORT`` clears ``CTRL.ENABLE`` in the same cycle and
ends the job in flight, which writes its status as ABORTED, or as the
status it would have had if it was already ending. A write with both bits
set leaves ``CTRL.ENABLE`` at 0 and, like every write of ``CTRL.ENABLE``
as 1, clears ``STATUS.QUEUE_ERROR``. The next job starts when software sets
``CTRL.ENABLE`` again.

On a queue error the block clears ``CTRL.ENABLE``, sets
``STATUS.QUEUE_ERROR`` and ``IRQ_STATUS.QUEUE_ERROR``, and records the
channel, the response, the ring index and the burst address in
``QERR_INFO`` and ``QERR_ADDR``.

A descriptor fetch that returns SLVERR or DECERR is a queue error. The
block stops fetching and ``RING_TAIL`` stays at the failing descriptor.
When software sets ``CTRL.ENABLE`` again the block fetches from
``RING_TAIL``.

A status write that returns SLVERR or DECERR is also a queue error. The
job keeps its outcome and stays in flight, so ``STATUS.BUSY`` stays set,
``RING_TAIL`` stays at the job, and the job sets neither
``IRQ_STATUS.JOB_DONE`` nor ``IRQ_STATUS.JOB_ERROR`` yet.
When software sets ``CTRL.ENABLE`` again the block writes the same status
word again, and the job then completes like any other. The job does not
run again, and a write of ``CTRL.ABORT`` meanwhile leaves its outcome
unchanged. The ring registers cannot be written while ``STATUS.BUSY`` is
set, so only a reset discards the kept word.

Interrupt
---------

``IRQ_STATUS.JOB_DONE`` is set when a job with the IRQ bit set completes
with DONE. ``IRQ_STATUS.JOB_ERROR`` is set when any job completes with
another outcome. ``IRQ_STATUS.QUEUE_ERROR`` is set on a queue error.
``o_irq`` is high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set.
When software clears a bit in the same cycle as the block sets it, the bit
stays set.

Memory traffic
--------------

Every burst is INCR with a size of 64 bytes and 1 to 32 beats, and never
crosses a 4 KiB boundary. Data reads use ARID 0 to 30 and descriptor
fetches use ARID 31 as one single-beat burst. At most 32 read bursts are
outstanding. Read data of different IDs may return in any order and
interleaved, and the block accepts them so. Each pass reads every scalar
and point of the job, in chunks of 16 items: the chunk's scalars (at most
eight beats) and its points (at most 32 beats), each split at 4 KiB. The
last chunk reads only the beats that hold its items. The result write is
one three-beat burst with every byte strobe set. The status write is one
single-beat burst to the descriptor with strobes on bytes 4 to 19 only.
Write IDs carry no meaning. The block may hold ``o_axi_rready`` and
``o_axi_bready`` low.

Method
------

Each scalar s is recoded into W signed digits of c bits. With carry_0 = 0,
window w takes v = ((s >> c w) mod 2^c) + carry_w. When v > 2^(c-1) the
digit is d_w = v - 2^c and carry_(w+1) = 1, otherwise d_w = v and
carry_(w+1) = 0. Digits lie in -(2^(c-1) - 1) to 2^(c-1), and the top
window never carries out. Bucket j of window w, for j = 1 to M, collects
the sum of the points whose digit in window w is j or -j, each negated
when its digit is negative. Window w then contributes
W_w = B_1 + 2 B_2 + ... + M B_M, and S = sum of 2^(c w) W_w over the
windows. Pass p accumulates windows pK to min(pK + K, W) - 1 over all
points, reduces them to their W_w, and the window results are combined
after the last pass. Zero digits and points at infinity issue no
accumulation.

Performance
-----------

Adder utilization of a job is ``PERF_ADDS`` divided by ``PERF_CYCLES``,
measured with the job alone in the block. The accumulation issue rate is
``PERF_ACC_ADDS`` divided by ``PERF_ACC_CYCLES``. The target below assumes
a memory with a read latency of 150 cycles and a ready signal that is low
on a random 20% of cycles, random scalars below r and the default window
parameters. Because every latency inside the block is the same at every
``FIELD_W``, it can be measured on a build of ``FIELD_W`` 64 with
``SCALAR_MODULUS`` r.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
   * - adder utilization, N = 2^16
     - at least 85%
   * - point adder
     - one addition per cycle, at most 120 cycles latency
   * - multiplier latency at ``FIELD_W`` 384
     - at most 40 cycles
