Coswig-CCL interface specification
==================================

Coswig-CCL finds the connected components (blobs) of a thresholded image and
writes one statistics record per blob. Software queues job descriptors
through a 32-bit AXI4-Lite slave. For each job the block reads a region of
interest (ROI) through an AXI4 read master, marks every pixel whose value
lies in a window as foreground, labels the foreground in one raster pass, and
writes the record of each blob to memory through an AXI4 write master as soon
as the blob is complete. It then posts a completion record and raises its
interrupt. The block never stores the image or a label image.

This document is what is seen at the ports and registers, fully enough to
predict every record, count and memory access of a job. How the units do it
is in the CCL microarchitecture notes. The block is independent of
Coswig-HIST, with which it shares only the pixel fetch and the common FIFO,
skid buffer and RAM wrappers.

Parameters
----------

One top module, ``csw_ccl``, is shipped with one parameter set.

==================  =======  ==================================================
Parameter           Shipped  Meaning
==================  =======  ==================================================
``LANES``           16       pixels a group, as read by the fetch unit
``AXI_DATA_WIDTH``  256      data width of the memory master
``MAX_WIDTH``       4096     largest ROI width
``MAX_HEIGHT``      4096     largest ROI height
``LABELS``          1024     size of the label pool
==================  =======  ==================================================

Unit tests and proofs may use smaller values. ``BUS_BYTES`` is
``AXI_DATA_WIDTH / 8`` (32).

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
``m_axi_aw*``       out    addr 40             record write address, same fields as AR
``m_axi_w*``        out    ``AXI_DATA_WIDTH``  record write data: ``wdata``, ``wstrb``,
                                               ``wlast``, ``wvalid``, ``wready``
``m_axi_b*``        in     2                   write response: ``bid``, ``bresp``,
                                               ``bvalid``, ``bready``
``irq``             out    1                   level interrupt, active high
==================  =====  ==================  ==========================================

AXI IDs are 4 bits wide. The block uses ID 0 for every read and every write,
so responses return in order. It ignores ``rid`` and ``bid``.

Memory traffic
--------------

Every burst is INCR with ``AxSIZE`` equal to the bus width (5), ``AxLOCK``
0, ``AxCACHE`` 4'b0011, ``AxPROT`` 0 and ``AxQOS`` 0, and never crosses a
256-byte boundary.

* Reads. Each ROI row is read on its own, from the bus-aligned beat holding
  its first byte to the beat holding its last byte, in address order. A burst
  runs from its first beat to the next 256-byte boundary or the row's last
  beat, whichever comes first. Rows are read in order, and up to 32 read
  bursts are outstanding. The reads of the next job may start once the
  reads of the current job have been issued. ``rready`` may be low at any
  time.
* Writes. Record k of a job (k counted from 0 over the records written) goes
  to ``DST + 64 * k`` and fills two beats. A burst holds one or more whole,
  consecutive records, so it is 2, 4, 6 or 8 beats long. Every byte of every
  beat is strobed. ``awvalid`` for a burst is never later than its first
  ``wvalid``. Records are written in the job's emission order, and the
  bursts of consecutive jobs follow each other in job order.
* A job with a bad descriptor makes no memory access.

Register map
------------

Registers are 32 bits wide at word addresses. Address bits 1:0 and the
``prot`` inputs are ignored. A write updates only the bytes whose ``wstrb``
bit is set. Reserved bits read 0 and ignore writes. Reads and writes of
addresses not listed below complete with SLVERR, read data 0 and no effect.
Writes to read-only registers are ignored and answer OKAY, and write-only
registers read 0 with OKAY. The slave performs one read and one write at a
time. The next write's address and data are accepted while a write response
waits, and that write takes effect after the response is taken. A write's
address and data may arrive in either order, and its response follows both.
A write takes effect at the clock edge at which its ``bvalid`` rises. A read
returns the registers as they are just after the clock edge that completes
its AR handshake.

=========  ==================  ======  =====================================================
Offset     Name                Access  Fields
=========  ==================  ======  =====================================================
``0x000``  ``ID``              RO      ``0x4353434C``
``0x004``  ``VERSION``         RO      [15:0] ``MINOR`` = 0, [31:16] ``MAJOR`` = 1,
                                       ``0x00010000``
``0x008``  ``CAPS0``           RO      [15:0] ``LABELS``, [23:16] ``LANES``
``0x00C``  ``CAPS1``           RO      [15:0] ``MAX_WIDTH``, [31:16] ``MAX_HEIGHT``
``0x010``  ``IRQ_ENABLE``      RW      [0] ``DONE``, [1] ``ERROR``
``0x014``  ``STATUS``          RO      [0] ``INIT_DONE``, [1] ``BUSY``, [2] ``DESC_FULL``,
                                       [11:8] ``DESC_COUNT``, [19:16] ``DONE_COUNT``,
                                       [24] ``IRQ``
``0x018``  ``ERROR``           W1C     [0] ``QUEUE_OVERFLOW``, [1] ``CONFIG``, [2] ``READ``,
                                       [3] ``WRITE``, [4] ``LABEL_OVERFLOW``
``0x100``  ``DESC_CTRL``       RW      [0] ``CONNECT8``, [3:2] ``FORMAT``, [23:16] ``TAG``
``0x104``  ``DESC_SRC_LO``     RW      [31:0] ROI base, bits 31:0
``0x108``  ``DESC_SRC_HI``     RW      [7:0] ROI base, bits 39:32
``0x10C``  ``DESC_STRIDE``     RW      [23:0] row stride in bytes
``0x110``  ``DESC_ROI``        RW      [15:0] ``WIDTH`` in pixels, [31:16] ``HEIGHT`` in rows
``0x114``  ``DESC_DST_LO``     RW      [31:0] output base, bits 31:0
``0x118``  ``DESC_DST_HI``     RW      [7:0] output base, bits 39:32
``0x11C``  ``DESC_WINDOW``     RW      [15:0] ``LO``, [31:16] ``HI``
``0x120``  ``DESC_MIN_AREA``   RW      [24:0] smallest area of a record that is kept
``0x124``  ``DESC_CAPACITY``   RW      [23:0] records the output region holds
``0x180``  ``DESC_PUSH``       WO      a write with any ``wstrb`` bit set pushes the
                                       descriptor registers into the queue
``0x200``  ``DONE_HEAD``       RO      flags and tag of the oldest completion record
``0x204``  ``DONE_POP``        WO      a write with any ``wstrb`` bit set pops the oldest
                                       completion record
``0x208``  ``DONE_FOUND``      RO      [23:0] blobs found by the oldest record's job
``0x20C``  ``DONE_WRITTEN``    RO      [23:0] records it wrote
``0x210``  ``DONE_FILTERED``   RO      [23:0] blobs it dropped by the area filter
=========  ==================  ======  =====================================================

Every RW register resets to 0. The descriptor registers are a staging area: a
push copies them and they keep their values, so a job that differs in one
field needs one write and a push.

``STATUS`` fields:

* ``INIT_DONE`` is set once the label pool has been filled after reset, at
  most ``LABELS + 64`` cycles after ``rst_n`` rises. Jobs may be queued
  before that and start after it.
* ``BUSY`` is set while any job is dispatched and not yet retired.
* ``DESC_COUNT`` is the number of queued descriptors not yet dispatched, 0 to
  8. ``DESC_FULL`` is set when it is 8.
* ``DONE_COUNT`` is the number of completion records waiting to be popped,
  0 to 8.
* ``IRQ`` is the value of ``irq``.

Completion record. ``DONE_HEAD`` holds its flags and tag, and
``DONE_FOUND``, ``DONE_WRITTEN`` and ``DONE_FILTERED`` its counts. All four
read 0 while no record waits.

=======  ===================  =============================================
Bits     ``DONE_HEAD`` field  Meaning
=======  ===================  =============================================
[0]      ``VALID``            a record is waiting
[2]      ``CONFIG_ERROR``     bad descriptor, nothing was read or written
[3]      ``READ_ERROR``       a read response of the job was not OKAY
[4]      ``WRITE_ERROR``      a write response of the job was not OKAY
[5]      ``LABEL_OVERFLOW``   the job ran out of labels
[6]      ``CAPACITY``         more records were kept than ``CAPACITY``
[15:8]   ``TAG``              ``TAG`` of the job's descriptor
=======  ===================  =============================================

Interrupt. ``irq`` is high while ``IRQ_ENABLE.DONE`` is set and
``DONE_COUNT`` is not 0, or while ``IRQ_ENABLE.ERROR`` is set and any
``ERROR`` bit is set. It follows a change of these conditions by one cycle.

Jobs
----

Descriptor
~~~~~~~~~~

``FORMAT`` gives the pixel width: 0 is 8 bits in one byte; 1, 2 and 3 are 10,
12 and 16 bits held LSB-aligned in a 16-bit little-endian container, whose
upper bits are ignored. ``PIXEL_BYTES`` is 1 for 8-bit pixels and 2 for the
others. Pixel (x, y) of the ROI, column x and row y counted from 0, is read
from ``SRC + y * STRIDE + x * PIXEL_BYTES`` modulo 2^40, and its value ``v``
is the byte or the container masked to the format width.

A descriptor is checked when it is dispatched. It is bad if any of these
holds:

* ``WIDTH`` is 0 or above ``MAX_WIDTH``, or ``HEIGHT`` is 0 or above
  ``MAX_HEIGHT``.
* ``SRC`` or ``STRIDE`` is not a multiple of ``PIXEL_BYTES``.
* ``DST`` is not a multiple of 64.

A bad descriptor becomes an empty job. It reads and writes nothing, its
counts are 0, and its record carries ``CONFIG_ERROR``. Every other field
value is legal. ``LO`` above ``HI`` gives an empty mask, and a ``CAPACITY``
of 0 writes no record but still counts.

Foreground and connectivity
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Pixel (x, y) is foreground when ``LO <= v <= HI``, compared as unsigned
16-bit numbers. Two foreground pixels are neighbours when they differ by one
in x or in y but not both (``CONNECT8`` = 0, 4-connectivity), or by at most
one in each (``CONNECT8`` = 1, 8-connectivity). A blob is a maximal set of
foreground pixels connected through neighbours. Pixels outside the ROI are
background.

Records
~~~~~~~

Each blob has one record. Its fields are sums over the blob's pixels, with
coordinates relative to the ROI origin:

================  =====  ==========================================
Field             Bits   Value
================  =====  ==========================================
area              25     number of pixels
xmin, xmax        12     smallest and largest x
ymin, ymax        12     smallest and largest y
sum x             36     sum of x
sum y             36     sum of y
sum x^2           48     sum of x * x
sum y^2           48     sum of y * y
sum xy            48     sum of x * y
sum of values     40     sum of ``v``
================  =====  ==========================================

Every field is exact for any legal job. A record is 64 bytes, 8 little-endian
64-bit words, with every bit not listed here 0:

======  =========  =========================================================
Word    Bytes      Contents
======  =========  =========================================================
0       0 to 7     [24:0] area
1       8 to 15    [11:0] xmin, [27:16] xmax, [43:32] ymin, [59:48] ymax
2       16 to 23   [35:0] sum x
3       24 to 31   [35:0] sum y
4       32 to 39   [47:0] sum x^2
5       40 to 47   [47:0] sum y^2
6       48 to 55   [47:0] sum xy
7       56 to 63   [39:0] sum of values
======  =========  =========================================================

Emission order
~~~~~~~~~~~~~~

A blob is complete when the row after its last row holds none of its pixels.
Blobs are emitted in the order of their last row (ymax), and within one last
row in the order of the column of their rightmost pixel in that row. Blobs
that end on the ROI's last row are emitted in the same order after the last
row has been read.

Filter, capacity and counts
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every emitted blob counts as found. A blob whose area is below ``MIN_AREA``
is filtered: it counts as filtered and is not written. The others are kept.
The first ``CAPACITY`` kept records are written, in emission order, and the
rest are counted but not written, which sets ``CAPACITY`` in the job's
record. So ``FOUND = FILTERED + kept`` and ``WRITTEN = min(kept, CAPACITY)``.
A ``MIN_AREA`` of 0 or 1 keeps every blob. ``WRITTEN`` counts the records
sent on the write channel whatever their write responses.

Labels and the walk
~~~~~~~~~~~~~~~~~~~

The block labels the image with a pool of ``LABELS`` labels that it reuses
within a job. Whether a job runs out of labels depends on the image alone.
The rule below gives it exactly, and a test can predict it.

A run is a maximal horizontal segment of foreground pixels in one row, from
column ``s`` to column ``e``. Runs a (row y) and b (row y - 1) touch when
``b.s <= a.e + 1`` and ``a.s <= b.e + 1`` in 8-connectivity, or ``b.s <=
a.e`` and ``a.s <= b.e`` in 4-connectivity. The walk of row y, for y from 0
to ``HEIGHT`` (row ``HEIGHT`` is an empty row after the last one, and row -1
is empty), takes the runs of rows y and y - 1 in steps. Let a be the first run
of row y not yet taken and b the first of row y - 1 not yet taken. A step
takes a when ``a.e < b.e``, b when ``b.e < a.e``, and both when they end in
the same column. When one row has no runs left, each step takes the next run
of the other.

The classes of row y are the connected components of the foreground of rows
0 to y that have a pixel in row y. In the walk of row y:

* A run of row y that touches no run of row y - 1 takes a new label at the
  step that takes it.
* A class of row y - 1 that no run of row y touches is a complete blob. Its
  record is emitted, and its label is freed, at the step that takes its
  rightmost run in row y - 1.
* When the runs of row y join k classes of row y - 1 into one class of row y,
  k - 1 of their labels lose. They are freed after the walk of row y + 1, so
  they are live during the walks of rows y and y + 1.

A label is live from the step that allocates it to the step that frees it,
and free from the step after. At an allocating step the number of live labels
is therefore ``C(y-1) + U(y-1) + A - E``, where ``C(y-1)`` is the number of
classes of row y - 1, ``U(y-1)`` the number of labels that lost in row y - 1,
and A and E the allocations and completions at earlier steps of row y. If it
equals ``LABELS``, the job has a label overflow at that step.

Since ``C(y-1) + U(y-1) <= R(y-1) + R(y-2)``, where R counts the runs of a
row, a job cannot run out of labels when every three consecutive rows hold
at most ``LABELS`` runs together. A row of width W holds at most
``ceil(W / 2)`` runs, so no ROI up to 682 pixels wide can overflow.

Completion
~~~~~~~~~~

A job ends in one of three ways.

* Normal. Every blob is emitted. The records and counts are as above.
* Label overflow. The job emits the blobs that complete at steps before the
  overflowing step, which are the first blobs of the same job on a larger
  pool, and then stops. It reads the rest of its ROI and drops it, and its
  record carries ``LABEL_OVERFLOW``. ``FOUND``, ``WRITTEN`` and ``FILTERED``
  count the emitted blobs only.
* Read error. A pixel is received when its bytes arrived in a beat before the
  first beat whose ``RRESP`` is not OKAY. A run of row y is received when
  every pixel of it and the pixel after it (for a run that ends at column
  ``WIDTH - 1``, the run alone) is received. The job emits the blobs of the
  error-free job whose completing step needs only received runs: a blob
  whose rightmost run in its last row y - 1 ends at column e is emitted when
  row y has a received run that ends after column e, or when every pixel of
  row y is received. These are the first blobs of the error-free job. The job
  then stops, and its record carries ``READ_ERROR``. Blobs ending on the
  last row are never emitted after a read error, and when the same job would
  also overflow, only the blobs before the earlier of the two points are
  emitted and both flags are set if the run that the overflowing step takes
  is received.

The label pool is full again before the next job's first step in every case.

Job flow
--------

A push appends the descriptor registers to an 8-entry descriptor queue. A
push into a full queue is dropped and sets ``ERROR.QUEUE_OVERFLOW``.

Jobs are dispatched in push order once ``INIT_DONE`` is set. Each dispatched
job holds one of 8 completion entries from dispatch until software pops its
record, so at most 8 jobs are between dispatch and pop, and dispatch waits
while every entry is held. No completion record is ever lost.

Jobs retire in dispatch order. A job retires when the write response of its
last record burst has arrived and its blob search has ended. A job that
writes no record, including an empty job, retires once its end has passed
through the block and the job ahead of it has retired. At retirement the
job's record becomes visible at ``DONE_HEAD`` behind all older records,
``DONE_COUNT`` goes up by one, and each error bit of the record sets the
same bit of ``ERROR``. ``CAPACITY`` sets no ``ERROR`` bit.

Errors
------

================================  =============================================================
Condition                         Outcome
================================  =============================================================
push into a full queue            push dropped, ``ERROR.QUEUE_OVERFLOW``
bad descriptor                    empty job, no memory traffic, record and ``ERROR.CONFIG``
read response not OKAY            records as under Completion, record and ``ERROR.READ``
label pool exhausted              records as under Completion, record and
                                  ``ERROR.LABEL_OVERFLOW``
more kept blobs than capacity     counted, not written, ``CAPACITY`` in the record only
write response not OKAY           the job's other writes go ahead, record and ``ERROR.WRITE``
unmapped register address         SLVERR, read data 0, no effect
pop of an empty completion queue  ignored
================================  =============================================================

After a read response that is not OKAY the block issues no further read for
the job and takes and drops the remaining beats of bursts already issued. A
read whose ``arvalid`` was already high when the error beat was accepted still
completes, as AXI requires. From the error on, no read is issued until every
beat of the failed job's bursts has arrived. Reads of the next job issued
before the error complete as usual. A write error marks only its own job.

Where requests meet
-------------------

=====================================================  ==================================================
Case                                                   Outcome
=====================================================  ==================================================
push into a full descriptor queue                      dropped, ``ERROR.QUEUE_OVERFLOW``
pop of an empty completion queue                       ignored, no error
W1C of an ``ERROR`` bit in the cycle it is set again   the bit stays set
push and dispatch in one cycle                         both take effect, unless the queue held 8
                                                       descriptors, in which case the push is dropped
pop and retirement in one cycle                        both take effect; a pop acts only on a record
                                                       that was visible before that cycle
read and write of one register                         the read sees the write only if the write's
                                                       ``bvalid`` rose at or before the edge that
                                                       completed the read's AR handshake
a label freed and allocated at neighbouring steps      the allocation waits for the label, never
                                                       overflows, and the new blob's record is exact
two runs of one class in one row (a U)                 both are added to the same record exactly once
the reads of the next job and the walk of this one     independent; the walk takes one job at a time
a job's records overlapping its ROI or a later job's   order free; software keeps them apart until the
                                                       writing job has retired
=====================================================  ==================================================

Reset
-----

The block has one clock and one reset. ``rst_n`` is synchronous and active
low, sampled at the rising edge of ``clk``. No transfer is accepted at an
edge that samples it low, and from the first such edge every ``ready`` and
``valid`` output is low while ``rst_n`` stays low. Outputs may show their old
values in the cycle before that first edge. Every queued descriptor, job in flight,
completion record, register and error bit is lost. AXI transactions
outstanding when reset asserts are abandoned, because the interconnect is
reset with the block.

The register slave accepts accesses from the first edge that samples
``rst_n`` high, so an access presented in the cycle in which ``rst_n`` rises
completes at that edge, and descriptors can be pushed from then on. The block then fills its label pool and sets
``STATUS.INIT_DONE``, and jobs start after that.

Performance
-----------

Throughput is the ROI's pixels over the cycles from the first read address
handshake to the retirement of the job, both counted, with a 120-cycle read
and write response latency and ``arready``, ``awready`` and ``wready`` never
held low by the memory.

==================================================================  ===========
Job                                                                 Pixels a
                                                                    cycle
==================================================================  ===========
typical mask: 1,024 x 1,024 8-bit pixels, 200 filled ellipses of    14
random centre, angle and semi-axes 4 to 64 pixels, value 255 on
0, window 128 to 255, 8-connectivity
512 x 512 one-pixel checkerboard, 4-connectivity                    0.9
512 x 512 one-pixel checkerboard, 8-connectivity                    0.9
==================================================================  ===========

A job alone in the block retires within 400 cycles of its last pixel beat
accepted on the typical mask.

Walk rate. The walk takes one step a cycle. Between rows it replays the
unions of the row it has just finished and frees the losing labels of the row
before, one a cycle each and in parallel, and then refills its lookahead. Row
y therefore takes at most ``R(y) + R(y-1) + max(M(y-1), M(y-2)) + L`` cycles
when its runs are waiting and the output never stalls, where M counts the
unions of a row (its losing labels) and ``L`` = 16 is the refill latency. A
row is counted from the cycle after the walk ends row y - 1 (for row 0, from
the cycle its first run is offered) to the cycle it ends row y. The final
pass after the last row has no such bound of its own, and the job's
completion latency covers it.

Run rate. Run extraction takes one cycle a group, or one cycle for each event
of a group that has several, where an event is the end of a run or the end
of the row. A row of k run ends in g groups therefore takes at most
``g + k + 1`` cycles there.
