Coswig-HIST interface specification
===================================

Coswig-HIST scatters pixels into bins. Software queues job descriptors through
a 32-bit AXI4-Lite slave. For each job the block reads a region of interest
(ROI) from memory through an AXI4 read master, turns every pixel into a bin
number and a signed weight, adds the weights into exact bins, and writes the
bins (and, in spectral mode, the combined spectra) to memory through an AXI4
write master. It then posts a completion record and raises its interrupt.

This document is what is seen at the ports and registers. Everything a test
needs to predict the block's memory traffic, results and records is given
here. How the units inside do it is in the microarchitecture notes.

Builds
------

One top module, ``csw_hist``, is built with two parameter sets.

=====================  ===========  ===========
Parameter              Large build  Small build
=====================  ===========  ===========
``LANES``              16           4
``AXI_DATA_WIDTH``     256          64
``SHARED_BINS``        4096         1024
``BANKS``              16           8
``PRIV_BINS``          256          64
=====================  ===========  ===========

``csw_hist_large`` and ``csw_hist_small`` are the two build tops. The bus
carries ``WORDS_PER_BEAT = AXI_DATA_WIDTH / 64`` output words a beat (4 and
1) and ``BUS_BYTES = AXI_DATA_WIDTH / 8`` bytes (32 and 8).

Ports
-----

Every port is synchronous to ``clk``. The reference clock is 384 MHz.

==================  =====  ==================  ==========================================
Port                Dir    Width               Use
==================  =====  ==================  ==========================================
``clk``             in     1                   clock
``rst_n``           in     1                   synchronous reset, active low
``s_axil_aw*``      in     addr 12             register write address (``awaddr``,
                                               ``awprot``, ``awvalid``, ``awready``)
``s_axil_w*``       in     32                  register write data (``wdata``, ``wstrb``,
                                               ``wvalid``, ``wready``)
``s_axil_b*``       out    2                   write response (``bresp``, ``bvalid``,
                                               ``bready``)
``s_axil_ar*``      in     addr 12             register read address (``araddr``,
                                               ``arprot``, ``arvalid``, ``arready``)
``s_axil_r*``       out    32                  read data (``rdata``, ``rresp``,
                                               ``rvalid``, ``rready``)
``m_axi_ar*``       out    addr 40             pixel read address: ``arid``, ``araddr``,
                                               ``arlen``, ``arsize``, ``arburst``,
                                               ``arlock``, ``arcache``, ``arprot``,
                                               ``arqos``, ``arvalid``, ``arready``
``m_axi_r*``        in     ``AXI_DATA_WIDTH``  pixel read data: ``rid``, ``rdata``,
                                               ``rresp``, ``rlast``, ``rvalid``, ``rready``
``m_axi_aw*``       out    addr 40             result write address, same fields as AR
``m_axi_w*``        out    ``AXI_DATA_WIDTH``  result write data: ``wdata``, ``wstrb``,
                                               ``wlast``, ``wvalid``, ``wready``
``m_axi_b*``        in     2                   write response: ``bid``, ``bresp``,
                                               ``bvalid``, ``bready``
``irq``             out    1                   level interrupt, active high
==================  =====  ==================  ==========================================

AXI IDs are ``AXI_ID_WIDTH`` = 4 bits wide. The block uses ID 0 for every read
and every write, so responses return in order. It ignores ``rid`` and ``bid``.

Memory traffic
--------------

Every burst is INCR with ``AxSIZE`` equal to the bus width, ``AxLOCK`` 0,
``AxCACHE`` 4'b0011, ``AxPROT`` 0 and ``AxQOS`` 0. A burst never crosses a
256-byte boundary, so it is at most 8 beats long in the large build and 32 in
the small build.

* Reads. Each ROI row is read on its own, from the bus-aligned beat holding
  its first byte to the beat holding its last byte, in address order. A burst
  runs from its first beat to the next 256-byte boundary or the row's last
  beat, whichever comes first. Rows are read in order. Up to 32 read bursts
  are outstanding. ``rready`` may be low at any time, and it follows the
  pixel pipeline's ready within the cycle (it is not driven from a register).
* Writes. A job's output words are written from the job's output base as one
  contiguous region, split into bursts the same way. Every byte of every beat
  is strobed, except the words of the last beat past the job's last word,
  whose ``wstrb`` bits are low. ``awvalid`` for a burst is never later than
  its first ``wvalid``. Bursts of consecutive jobs follow each other in job
  order.
* A job with a bad descriptor makes no memory access.

Register map
------------

Registers are 32 bits wide at word addresses, and address bits 1:0 and the
``prot`` inputs are ignored. A write updates only the bytes whose ``wstrb``
bit is set. Reserved bits read 0 and ignore writes. Reads and
writes of addresses not listed below complete with SLVERR, read data 0, and
no effect. Writes to read-only registers are ignored and answer OKAY. The
slave performs one read and one write at a time. The next write's address
and data are accepted while a write response waits, and that write takes
effect after the response is taken. A write's address and data may arrive
in either order, and its response follows both. A write takes effect at the
clock edge at which its ``bvalid`` rises. A read returns the registers as
they are just after the clock edge that completes its AR handshake.

=========  ==================  ======  =====================================================
Offset     Name                Access  Fields
=========  ==================  ======  =====================================================
``0x000``  ``ID``              RO      ``0x43535748``
``0x004``  ``VERSION``         RO      [15:0] ``MINOR`` = 0, [31:16] ``MAJOR`` = 1,
                                       ``0x00010000`` for release 1.0
``0x008``  ``CAPS0``           RO      [7:0] ``LANES``, [15:8] ``BANKS``,
                                       [23:16] ``WORDS_PER_BEAT``
``0x00C``  ``CAPS1``           RO      [15:0] ``SHARED_BINS``, [31:16] ``PRIV_BINS``
``0x010``  ``IRQ_ENABLE``      RW      [0] ``DONE``, [1] ``ERROR``
``0x014``  ``STATUS``          RO      [0] ``INIT_DONE``, [1] ``BUSY``, [2] ``DESC_FULL``,
                                       [12:8] ``DESC_COUNT``, [20:16] ``DONE_COUNT``,
                                       [24] ``IRQ``
``0x018``  ``ERROR``           W1C     [0] ``QUEUE_OVERFLOW``, [1] ``CONFIG``, [2] ``READ``,
                                       [3] ``WRITE``, [4] ``BIN_OVERFLOW``
``0x01C``  ``SWEEP_PERIOD``    RW      [23:0] cycles between private sweeps, 0 is off
``0x100``  ``DESC_CTRL``       RW      [0] ``MODE``, [3:2] ``FORMAT``, [7:4] ``SHIFT``,
                                       [10:8] ``PAIRS_M1``, [23:16] ``TAG``
``0x104``  ``DESC_SRC_LO``     RW      [31:0] ROI base, bits 31:0
``0x108``  ``DESC_SRC_HI``     RW      [7:0] ROI base, bits 39:32
``0x10C``  ``DESC_STRIDE``     RW      [23:0] row stride in bytes
``0x110``  ``DESC_ROI``        RW      [15:0] ``WIDTH`` in pixels, [31:16] ``HEIGHT`` in rows
``0x114``  ``DESC_DST_LO``     RW      [31:0] output base, bits 31:0
``0x118``  ``DESC_DST_HI``     RW      [7:0] output base, bits 39:32
``0x11C``  ``DESC_BINS``       RW      [12:0] ``BINS``, value bins per tile
``0x120``  ``DESC_OFFSET``     RW      [15:0] ``OFFSET``
``0x124``  ``DESC_TILES``      RW      [12:0] ``TILES_X``, [28:16] ``TILES_Y``
``0x128``  ``DESC_TILE_SIZE``  RW      [15:0] ``TILE_WIDTH``, [31:16] ``TILE_HEIGHT``
``0x140``  ``DESC_PAIR0``      RW      [5:0] ``K1``, [13:8] ``K2``; pairs 1 to 7 follow
                                       at ``0x144`` to ``0x15C``
``0x180``  ``DESC_PUSH``       WO      a write with any ``wstrb`` bit set pushes the
                                       descriptor registers into the queue
``0x200``  ``DONE_HEAD``       RO      oldest completion record, see below
``0x204``  ``DONE_POP``        WO      a write with any ``wstrb`` bit set pops the oldest
                                       completion record
=========  ==================  ======  =====================================================

Write-only registers read 0 with OKAY. Every RW register resets to 0. The
descriptor registers are only a staging area. A push copies them, and they
keep their values, so a job that differs in one field needs one write and a
push.

``STATUS`` fields:

* ``INIT_DONE`` is set once the bins have been cleared after reset. Jobs are
  queued before that and dispatched in push order once ``INIT_DONE`` is set.
* ``BUSY`` is set while any job is dispatched and not yet retired.
* ``DESC_COUNT`` is the number of queued descriptors not yet dispatched, 0 to
  16. ``DESC_FULL`` is set when it is 16.
* ``DONE_COUNT`` is the number of completion records waiting to be popped.
* ``IRQ`` is the value of ``irq``.

Completion record (``DONE_HEAD``):

=======  ==================  ==============================================
Bits     Field               Meaning
=======  ==================  ==============================================
[0]      ``VALID``           a record is waiting; all other bits are 0 if not
[1]      ``PRIVATE``         the job used the private bins
[2]      ``CONFIG_ERROR``    bad descriptor, nothing was read or written
[3]      ``READ_ERROR``      a read response of the job was not OKAY
[4]      ``WRITE_ERROR``     a write response of the job was not OKAY
[5]      ``BIN_OVERFLOW``    a bin of the job was clamped
[15:8]   ``TAG``             ``TAG`` of the job's descriptor
=======  ==================  ==============================================

Interrupt. ``irq`` is high while ``IRQ_ENABLE.DONE`` is set and
``DONE_COUNT`` is not 0, or while ``IRQ_ENABLE.ERROR`` is set and any
``ERROR`` bit is set. It follows a change of these conditions by one cycle.

Jobs
----

Descriptor
~~~~~~~~~~

``MODE`` 0 is a histogram and 1 is a spectral job. ``FORMAT`` gives the pixel
width: 0 is 8 bits in one byte; 1, 2 and 3 are 10, 12 and 16 bits held
LSB-aligned in a 16-bit little-endian container, whose upper bits are
ignored. The pixel size ``PIXEL_BYTES`` is 1 for 8-bit pixels and 2 for the
others. Pixel (x, y) of the ROI (column x, row y) is read from address
``SRC + y * STRIDE + x * PIXEL_BYTES``, modulo 2^40.

Checks
~~~~~~

A descriptor is checked when it is dispatched. It is bad if any of these
holds:

* ``WIDTH`` or ``HEIGHT`` is 0.
* ``SRC`` or ``STRIDE`` is not a multiple of ``PIXEL_BYTES``.
* ``DST`` is not a multiple of ``BUS_BYTES``.
* Histogram: ``BINS``, ``TILES_X``, ``TILES_Y``, ``TILE_WIDTH`` or
  ``TILE_HEIGHT`` is 0, or ``TILES_X * TILES_Y * BINS`` exceeds
  ``SHARED_BINS``.
* Spectral: ``WIDTH`` differs from ``HEIGHT``, or is odd, below 4 or above 64;
  or ``K1`` or ``K2`` of a used pair (0 to ``PAIRS_M1``) is not below N.

A bad descriptor becomes an empty job. It reads and writes nothing, and its
record carries ``CONFIG_ERROR`` with ``PRIVATE`` 0.

Histogram mode
~~~~~~~~~~~~~~

``B = BINS`` value bins per tile, ``T = TILES_X * TILES_Y`` tiles. For a pixel
value ``x`` at column ``c`` and row ``r``:

* ``d = x - OFFSET`` as a signed number.
* If ``d < 0`` the pixel counts in the underflow bin.
* Otherwise ``v = d >> SHIFT``. If ``v >= B`` the pixel counts in the overflow
  bin.
* Otherwise it counts in value bin ``t * B + v`` with tile
  ``t = ty * TILES_X + tx``, ``tx = min(c / TILE_WIDTH, TILES_X - 1)`` and
  ``ty = min(r / TILE_HEIGHT, TILES_Y - 1)`` (integer division). The last tile
  column and row take any remainder of the ROI, and tiles that the ROI does
  not reach stay 0.

Each pixel adds 1. Underflow and overflow are counted once for the job, not
per tile. The value bins, underflow and overflow sum to ``WIDTH * HEIGHT``.

The job writes ``T * B + 2`` words: value bins 0 to ``T * B - 1`` in order,
then underflow, then overflow.

Spectral mode
~~~~~~~~~~~~~

The ROI is an N x N block, ``N = WIDTH``, ``M = N / 2``, with
``P = PAIRS_M1 + 1`` frequency pairs ``(K1, K2)``. The engine forms the phase
bins of the Mapped Real Transform (see *The Mapped Real Transform* reference
thesis, chapter 3). Pixel ``x`` at row ``n1`` and column ``n2`` has, for pair
j, the phase ``p = (n1 * K1 + n2 * K2) mod N``. It adds ``x`` to phase bin
``j * M + p`` when ``p < M``, and subtracts it from phase bin
``j * M + p - M`` otherwise. The pixel value is the unsigned format value.

The combine step then forms, per pair,

``X(K1, K2) = sum over p < M of Y(p) * (C(p) - i * S(p))``

with ``C(p) = round(cos(pi * p / M) * 2^17)`` and
``S(p) = round(sin(pi * p / M) * 2^17)``, rounded to nearest with ties away
from zero. The sums ``RE = sum Y(p) * C(p)`` and ``IM = -sum Y(p) * S(p)``
are exact integers. The outputs are ``floor((RE + 2^12) / 2^13)`` and
``floor((IM + 2^12) / 2^13)``: 40-bit signed numbers with 4 fractional bits.
Each output is within ``2^-17 * sum |Y(p)|`` plus one output LSB (1/16) of the
double-precision 2-D DFT of the block at ``(K1, K2)``.

The job writes ``P * M + 2 * P`` words: phase bins 0 to ``P * M - 1``
(pair-major), then the real and imaginary output of pair 0, pair 1 and so
on.

Output words
~~~~~~~~~~~~

Word i of a job goes to ``DST + 8 * i``. Every word is a 64-bit little-endian
two's-complement value, sign-extended from its 48-bit bin or 40-bit spectral
output.

Bins are 48-bit signed and exact. A sum that would leave the 48-bit range is
clamped to -2^47 or 2^47 - 1, and the job's record carries ``BIN_OVERFLOW``.
No job that passes the checks can reach this limit (a histogram counts fewer
than 2^32 pixels, and a spectral block sums at most 4,096 pixels of 16
bits), so the clamp guards the bins only.

Private and direct path
~~~~~~~~~~~~~~~~~~~~~~~

A job uses the private bins when it is a histogram with ``T = 1`` and
``B <= PRIV_BINS``, or a spectral job with ``P * M <= PRIV_BINS``. Every
spectral job of the large build does. Other jobs go directly to the shared
bins. The path changes only timing and the ``PRIVATE`` bit of the record,
never a result.

Job flow
--------

Queue and dispatch
~~~~~~~~~~~~~~~~~~

A push appends the descriptor registers to a 16-entry descriptor queue. A push
into a full queue is dropped and sets ``ERROR.QUEUE_OVERFLOW``.

Jobs are dispatched in push order. Each dispatched job holds one of 16
completion entries from dispatch until software pops its record, so at most
16 jobs are between dispatch and pop. When every entry is held, dispatch
waits. No completion record is ever lost.

Two bin sets alternate. Jobs take sets 0, 1, 0, 1, and so on in dispatch
order, empty jobs included. A job is dispatched only when its set has been
read out by the job two places before it. The sweep period is sampled when
a job is dispatched.

Completion
~~~~~~~~~~

Jobs retire in dispatch order. A job retires when the write response of its
last burst has arrived. An empty job passes through the pipeline as a marker
only, and retires once that marker has reached the end of the pipeline and
the job ahead of it has retired. At retirement the job's record becomes
visible at ``DONE_HEAD`` behind all older records, ``DONE_COUNT`` goes up by
one, and each error bit of the record sets the same bit of ``ERROR``.

Errors
------

================================  =============================================================
Condition                         Outcome
================================  =============================================================
push into a full queue            push dropped, ``ERROR.QUEUE_OVERFLOW``
bad descriptor                    empty job, no memory traffic, record and
                                  ``ERROR.CONFIG``
read response not OKAY            see below, record and ``ERROR.READ``
write response not OKAY           the job's other writes go ahead, record and ``ERROR.WRITE``
bin sum outside 48 bits           bin clamped, record and ``ERROR.BIN_OVERFLOW``
unmapped register address         SLVERR, read data 0, no effect
pop of an empty completion queue  ignored
================================  =============================================================

After a read response that is not OKAY, the block counts every pixel whose
bytes arrived in an earlier beat of the job, and no pixel of that beat or of
any later beat of the job. It issues no further reads for the job, and takes
and drops the remaining beats of bursts already issued. It then reads out
the partial bins as usual. A read whose ``arvalid`` was already high when
the error beat was accepted still completes, as AXI requires, and its beats
are taken and dropped. From the error on, no read is issued until every beat
of the failed job's bursts has arrived. Reads of the next job that were
issued before the error complete as usual, and their beats belong to that
job.

A write error marks only its own job.

Where requests meet
-------------------

=====================================================  ==================================================
Case                                                   Outcome
=====================================================  ==================================================
several lanes of one group on one bin                  each is counted once; the order of the adds is
                                                       free because the sums are exact
same-bin updates in flight                             each is counted once
a pixel update meeting a private flush of its bin      counted exactly once, either in the flushed
                                                       value or in the bin after the flush
readout of one set and accumulation into the other     independent
push into a full descriptor queue                      dropped, ``ERROR.QUEUE_OVERFLOW``
pop of an empty completion queue                       ignored, no error
W1C of an ``ERROR`` bit in the cycle it is set again   the bit stays set
push and dispatch in one cycle                         both take effect, unless the queue held 16
                                                       descriptors, in which case the push is dropped
pop and retirement in one cycle                        both take effect; a pop acts only on a record
                                                       that was visible before that cycle
read and write of one register                         the read sees the write only if the write's
                                                       ``bvalid`` rose at or before the edge that
                                                       completed the read's AR handshake
a job's output overlapping the ROI of a later job      order free; software keeps them apart until the
                                                       writing job has retired
=====================================================  ==================================================

Reset
-----

The block has one clock and one reset. ``rst_n`` is synchronous and active
low, sampled at the rising edge of ``clk``. No transfer is accepted at an
edge that samples it low, and from the first such edge every ``ready`` and
``valid`` output is low while ``rst_n`` stays low. Outputs may still show
their old values in the cycle before that first edge. Every queued
descriptor, job in flight, completion record, register and error bit is
lost. AXI transactions outstanding when reset asserts are abandoned,
because the interconnect is reset with the block.

The register slave raises ``awready``, ``wready`` and ``arready`` with
``rst_n``, so an access presented in the cycle in which ``rst_n`` rises is
accepted at the first edge that samples it high, and descriptors can be
pushed from then on. The block then clears both bin sets and the private
bins, which takes at most 300 cycles, and sets ``STATUS.INIT_DONE``. Jobs
start after that.

Performance
-----------

Throughput is pixels over the cycles from the first to the last pixel beat
accepted, both counted, for 256x256 12-bit pixels on bus-aligned rows with a
120-cycle read latency and registers at reset values.

==========================================  ===========  ===========
Job                                         Large build  Small build
==========================================  ===========  ===========
random pixels into 256 (small: 64) bins     15.5         3.8
flat frame, private path                    15.5         3.8
random pixels into 4,096 (1,024) bins       10           2.5
==========================================  ===========  ===========

A row whose first byte is not bus-aligned can take one beat more than an
aligned row of the same length, and never more than one. A spectral job
issues each group of ``LANES`` pixels once per pair, so it takes at least
``P`` cycles a group. On the direct path, lanes that meet in one bank add
replay cycles, up to ``LANES * P`` cycles a group when every lane of every
group hits a distinct bin of one bank.

Completion is counted from the last pixel beat accepted to the rise of
``irq``, for a job that is alone in the block, with ``IRQ_ENABLE.DONE`` set,
and with ``awready`` and ``wready`` always high. ``B`` is the job's number of
output beats and ``L`` the write response latency in cycles.

* A job on the private path completes within 400 cycles with a read and
  write response latency of 120 cycles, even with every private entry dirty.
* Any other job completes within ``40 + B + L + LANES * H`` cycles, with
  ``H = 18 + G * P``. ``G`` is 4 for 8-bit pixels and 3 for wider ones, and
  ``P`` is 1 for a histogram. These are the direct histograms and, in the
  small build, the spectral jobs with ``P * M`` above ``PRIV_BINS``.

``H`` is the number of lane beats that can be held between the fetch output
and the bank queues when the last pixel beat is accepted. The fetch unit
holds its output group and up to three more groups of 8-bit pixels (two of
wider ones), and each group is issued once per pair. The index unit holds 5
beats, the private unit 8 and the conflict unit 5. Value bin or phase bin
``n`` lies in bank ``n mod BANKS``, and each bank takes one update a cycle. A
beat whose lanes hit distinct bins of one bank is therefore replayed until
every lane is in, which takes up to ``LANES`` cycles, and the held beats
drain in at most ``LANES * H`` cycles. The 40 cycles cover the path from the
fetch output to the bank queues, the bank queues behind the end-of-job
marker, the drain of the bin set and the readout, write and retirement path.
The output is written at one beat a cycle, and its last write response comes
``L`` cycles after its last beat.

With ``L`` = 120, a 4,096-bin histogram of 12-bit pixels in the large build
(1,025 beats) must complete within 1,521 cycles. The small build's spectral
job with N = 64, 8 pairs and 8-bit pixels is a direct job of 272 beats, so
its bound is 632 cycles, above the 400 cycles of the private path.

A private sweep runs every ``SWEEP_PERIOD`` cycles when that register is not
0. A pass flushes each dirty private word of every lane and takes one op
slot per dirty word, whether or not pixels are waiting, so it stalls pixel
intake for up to ``PRIV_BINS / 2`` cycles. The targets above hold with the
sweep off and with a period of at least 4,096 cycles (large build) or 700
cycles (small build).

The next job's reads are issued before the last beat of the job ahead. After
a private job, the next job's pixels wait for that job's end flush, up to
``PRIV_BINS / 2`` cycles.
