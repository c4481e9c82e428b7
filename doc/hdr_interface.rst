Coswig-HDR interface specification
==================================

Coswig-HDR merges up to four raw exposures of one scene into one 24-bit
linear frame and blends that frame with the previous output frame under a
3x3 motion measure (temporal denoise). Software queues job descriptors and
tunes up to four parameter sets through a 32-bit AXI4-Lite slave. For each
job the block reads the exposures and, with temporal denoise, the previous
frame through an AXI4 read master, writes one 32-bit word per pixel through
an AXI4 write master, then posts a completion record and raises its
interrupt. Demosaic, white balance and tone mapping are outside the block,
and so is any spatial filter.

This document is what is seen at the ports and registers, fully enough to
predict every output word, count and memory access of a job. How the units
do it is in the HDR microarchitecture notes. The block is independent of
Coswig-HIST and Coswig-CCL, with which it shares only the common register
slave, queues, FIFO, skid buffer and RAM wrappers.

Parameters
----------

One top module, ``csw_hdr``, is shipped with one parameter set.

==================  =======  ==================================================
Parameter           Shipped  Meaning
==================  =======  ==================================================
``LANES``           8        pixels a group
``AXI_DATA_WIDTH``  256      data width of the memory master
``MAX_WIDTH``       4096     largest frame width
``MAX_HEIGHT``      4096     largest frame height
``EXPOSURES``       4        most exposures a job reads
``PARAM_SETS``      4        parameter sets
==================  =======  ==================================================

``LANES`` and ``AXI_DATA_WIDTH`` take only their shipped values. Unit tests
may use smaller values of the others.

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
``m_axi_ar*``       out    addr 40             frame read address: ``arid``, ``araddr``,
                                               ``arlen``, ``arsize``, ``arburst``,
                                               ``arlock``, ``arcache``, ``arprot``,
                                               ``arqos``, ``arvalid``, ``arready``
``m_axi_r*``        in     256                 frame read data: ``rid``, ``rdata``,
                                               ``rresp``, ``rlast``, ``rvalid``, ``rready``
``m_axi_aw*``       out    addr 40             output write address, same fields as AR
``m_axi_w*``        out    256                 output write data: ``wdata``, ``wstrb``,
                                               ``wlast``, ``wvalid``, ``wready``
``m_axi_b*``        in     2                   write response: ``bid``, ``bresp``,
                                               ``bvalid``, ``bready``
``irq``             out    1                   level interrupt, active high
==================  =====  ==================  ==========================================

AXI IDs are 4 bits wide. The block uses ID 0 for every read and every write,
so responses return in order. It ignores ``rid`` and ``bid``.

Frames in memory
----------------

A job has a frame of ``WIDTH`` x ``HEIGHT`` pixels, column x and row y
counted from 0. Addresses are taken modulo 2^40.

* Exposure i (0 to E-1, exposure 0 the longest) holds pixel (x, y) at
  ``EXP_i + y * RAW_STRIDE + 2 * x`` as a 16-bit little-endian container.
  Its raw value ``v`` is the container masked to the format width, so the
  bits above the format are ignored.
* The previous frame holds pixel (x, y) at ``PREV + y * OUT_STRIDE + 4 * x``
  as a 32-bit little-endian word. Its value ``p`` is bits 23..0. The other
  bits are ignored.
* The output frame gets pixel (x, y) at ``OUT + y * OUT_STRIDE + 4 * x`` as
  a 32-bit little-endian word.

Output word:

========  ==========  ====================================================
Bits      Field       Meaning
========  ==========  ====================================================
[23:0]    value       denoised linear value, or the merged value without
                      temporal denoise
[26:24]   ghost       bit 24 + i set when pair i (exposures i and i + 1)
                      was found to be a ghost
[27]      clipped     the shortest exposure used was clipped
[31:28]   motion      motion index ``kidx`` (0 to 15), 0 without temporal
                      denoise
========  ==========  ====================================================

``PREV`` may equal ``OUT``: the job then updates the previous frame in place
(see Ordering).

Memory traffic
--------------

Every burst is INCR with ``AxSIZE`` 5 (32 bytes), ``AxLOCK`` 0, ``AxCACHE``
4'b0011, ``AxPROT`` 0 and ``AxQOS`` 0, and never crosses a 256-byte
boundary. Every base address and stride is a multiple of 256 bytes, so each
row starts on a burst boundary.

Reads. A row is read in slices of 128 pixels from its left edge; the last
slice of a row holds the rest, ``WIDTH mod 128`` pixels when that is not 0.
For a slice of n pixels starting at column x0 the block reads, in this
order:

* for each exposure i from 0 to E-1, one burst of n / 16 beats from
  ``EXP_i + y * RAW_STRIDE + 2 * x0``;
* with temporal denoise, one burst of ``min(n, 64) / 8`` beats from
  ``PREV + y * OUT_STRIDE + 4 * x0`` and, when n is above 64, a second
  burst of ``(n - 64) / 8`` beats from 256 bytes further on.

Slices follow in raster order, and the next job's reads follow the last
slice of the job before. A slice therefore has from 1 to 6 bursts. No read
falls outside the frames of a job, and a job with a bad descriptor reads
nothing. Up to 32 read bursts are outstanding. ``rready`` may be low at any
time. A read burst whose beats carry a response other than OKAY is
described under Errors.

Writes. Output row y is written from its left edge in bursts of up to 8
beats (64 pixels, 256 bytes): burst k of the row covers pixels 64k to
``min(64k + 63, WIDTH - 1)``. A job cut by a read error writes these bursts
up to the last group of its prefix, and the burst that holds that group
ends with it, so it has from 1 to 8 beats. Each beat holds 8 words, every byte strobed,
word j of the beat in bytes 4j to 4j + 3. Rows are written in order, and
the writes of consecutive jobs follow each other in job order. ``awvalid``
for a burst is never later than its first ``wvalid``. Up to 32 write
bursts are outstanding, and ``bready`` may be low at any time. A job
without a read error writes every pixel of its frame exactly once. A job
with a bad descriptor writes nothing.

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

=====================  ====================  ======  ==============================================
Offset                 Name                  Access  Fields
=====================  ====================  ======  ==============================================
``0x000``              ``ID``                RO      ``0x43534844``
``0x004``              ``VERSION``           RO      [15:0] ``MINOR`` = 1, [31:16] ``MAJOR`` = 0,
                                                     ``0x00000001``
``0x008``              ``CAPS0``             RO      [7:0] ``LANES``, [11:8] ``EXPOSURES``,
                                                     [15:12] ``PARAM_SETS``
``0x00C``              ``CAPS1``             RO      [15:0] ``MAX_WIDTH``, [31:16] ``MAX_HEIGHT``
``0x010``              ``IRQ_ENABLE``        RW      [0] ``DONE``, [1] ``ERROR``
``0x014``              ``STATUS``            RO      [1] ``BUSY``, [2] ``DESC_FULL``,
                                                     [7:4] ``SET_LOCKED``, [11:8] ``DESC_COUNT``,
                                                     [19:16] ``DONE_COUNT``, [24] ``IRQ``
``0x018``              ``ERROR``             W1C     [0] ``QUEUE_OVERFLOW``, [1] ``CONFIG``,
                                                     [2] ``READ``, [3] ``WRITE``, [4] ``LOCKED``
``0x100``              ``DESC_CTRL``         RW      [2:0] ``EXPOSURES`` (E), [6:4] ``FORMAT``,
                                                     [8] ``TEMPORAL``, [9] ``GHOST_POLICY``,
                                                     [10] ``BARRIER``, [13:12] ``SET``,
                                                     [23:16] ``TAG``
``0x104``              ``DESC_SIZE``         RW      [15:0] ``WIDTH``, [31:16] ``HEIGHT``
``0x108``              ``DESC_RAW_STRIDE``   RW      [23:0] exposure row stride in bytes
``0x10C``              ``DESC_OUT_STRIDE``   RW      [23:0] output and previous frame row stride
                                                     in bytes
``0x110 + 8i``         ``DESC_EXP_LO``\ i    RW      [31:0] ``EXP_i`` bits 31:0, i = 0 to 3
``0x114 + 8i``         ``DESC_EXP_HI``\ i    RW      [7:0] ``EXP_i`` bits 39:32
``0x130``              ``DESC_PREV_LO``      RW      [31:0] ``PREV`` bits 31:0
``0x134``              ``DESC_PREV_HI``      RW      [7:0] ``PREV`` bits 39:32
``0x138``              ``DESC_OUT_LO``       RW      [31:0] ``OUT`` bits 31:0
``0x13C``              ``DESC_OUT_HI``       RW      [7:0] ``OUT`` bits 39:32
``0x180``              ``DESC_PUSH``         WO      a write with any ``wstrb`` bit set pushes the
                                                     descriptor registers into the queue
``0x200``              ``DONE_HEAD``         RO      flags and tag of the oldest completion record
``0x204``              ``DONE_POP``          WO      a write with any ``wstrb`` bit set pops the
                                                     oldest completion record
``0x208``              ``DONE_GHOST``        RO      [24:0] ghost count of the oldest record
``0x20C``              ``DONE_CLIPPED``      RO      [24:0] clipped count
``0x210``              ``DONE_MOTION``       RO      [24:0] high-motion count
``0x400 + 0x80s + r``  ``SET``\ s            RW      parameter set s (0 to 3), register r as in
                                                     the set table below
=====================  ====================  ======  ==============================================

Every RW register resets to 0, the parameter sets included. The descriptor
registers are a staging area: a push copies them and they keep their
values, so a job that differs in one field needs one write and a push.

``STATUS`` fields:

* ``BUSY`` is set while any job is dispatched and not yet retired.
* ``DESC_FULL`` is set when ``DESC_COUNT`` is 8.
* ``SET_LOCKED`` bit s is set while parameter set s is locked.
* ``DESC_COUNT`` is the number of queued descriptors not yet dispatched, 0
  to 8.
* ``DONE_COUNT`` is the number of completion records waiting to be popped,
  0 to 8.
* ``IRQ`` is the value of ``irq``.

Completion record. ``DONE_HEAD`` holds its flags and tag, and
``DONE_GHOST``, ``DONE_CLIPPED`` and ``DONE_MOTION`` its counts. All four
read 0 while no record waits. A pop removes only a record that was waiting
before the clock edge of its response; with no record waiting it has no
effect.

=======  ===================  =============================================
Bits     ``DONE_HEAD`` field  Meaning
=======  ===================  =============================================
[0]      ``VALID``            a record is waiting
[2]      ``CONFIG_ERROR``     bad descriptor, nothing was read or written
[3]      ``READ_ERROR``       a read response of the job was not OKAY
[4]      ``WRITE_ERROR``      a write response of the job was not OKAY
[15:8]   ``TAG``              ``TAG`` of the job's descriptor
=======  ===================  =============================================

The counts are taken over the words the job wrote: ghost counts words with
any ghost bit set, clipped counts words with bit 27 set, and high-motion
counts words whose motion index is 15.

A write of 1 to an ``ERROR`` bit at the clock edge at which the same error
occurs again leaves the bit set.

Interrupt. ``irq`` is high while ``IRQ_ENABLE.DONE`` is set and
``DONE_COUNT`` is not 0, or while ``IRQ_ENABLE.ERROR`` is set and any
``ERROR`` bit is set. It follows a change of these conditions by one cycle.

Parameter sets
~~~~~~~~~~~~~~

Set s occupies the 128-byte window from ``0x400 + 0x80 * s``. Offsets in
the table are from the start of the window. Offsets in the window that are
not listed are unmapped.

===========  ================  ==============================================================
Offset       Name              Fields
===========  ================  ==============================================================
``0x00+4i``  ``GAIN``\ i       [19:0] gain of exposure i, unsigned Q12.8 (256 is 1.0)
``0x10+8i``  ``BLACK_A``\ i    [15:0] black level of exposure i at quad position 0,
                               [31:16] at position 1
``0x14+8i``  ``BLACK_B``\ i    [15:0] black level at position 2, [31:16] at position 3
``0x30+4j``  ``KNEE``\ j       [15:0] ``KNEE`` of pair j (raw value of exposure j),
                               [31:16] ``SLOPE``, unsigned Q8.8
``0x3C+4j``  ``GHOST``\ j      [23:0] ``BASE`` of pair j, [28:24] ``SHIFT``
``0x48``     ``SATURATION``    [15:0] raw saturation level of the shortest exposure
``0x4C``     ``TEMPORAL``      [4:0] ``DIFF_SHIFT``
``0x50+4m``  ``MOTION_SHIFT``  m = 0 to 2: entry 8m + k in bits [4k+3:4k], k = 0 to 7
``0x60+4m``  ``BLEND``         m = 0 to 7: entry 2m in [8:0], entry 2m + 1 in [24:16]
===========  ================  ==============================================================

i runs from 0 to 3 and j from 0 to 2. A ``BLEND`` entry is clamped to 256
after the written bytes are merged with the stored value, so a byte write
can also be clamped. Windows of sets at or above ``PARAM_SETS`` are
unmapped, and their ``SET_LOCKED`` bits read 0. ``DESC_EXP_LO`` and
``DESC_EXP_HI`` stay mapped for every i from 0 to 3 whatever ``EXPOSURES``
is. The quad position of pixel (x, y) is
``c = 2 * (y mod 2) + (x mod 2)``, so one set serves any Bayer phase and a
mono sensor.

A set is locked while any pushed job names it and has not retired: each set
has a count of such jobs, raised when a push is accepted into the queue and
lowered when the job's completion record is filled. A write to a mapped
register of a locked set answers SLVERR, sets ``ERROR.LOCKED`` and leaves
the set unchanged. It is judged against the count as it is just before the
clock edge of its response. Reads of a set always answer OKAY.

Jobs
----

Descriptor
~~~~~~~~~~

=================  ==============================================================
Field              Meaning
=================  ==============================================================
``EXPOSURES``      E, the number of exposures, 1 to 4, longest first
``FORMAT``         raw width: 0 is 10 bits, 1 is 12, 2 is 14, 3 is 16
``TEMPORAL``       1 reads the previous frame and denoises
``GHOST_POLICY``   on a ghost, 0 keeps the longer exposure, 1 takes the shorter
``BARRIER``        1 starts the job's reads only after every earlier job retired
``SET``            parameter set of the job
``TAG``            copied to the completion record
=================  ==============================================================

A descriptor is checked when it is pushed. It is bad if any of these
holds:

* E is 0 or above ``EXPOSURES``, or ``FORMAT`` is above 3.
* ``SET`` is not below ``PARAM_SETS`` (possible only in a build with fewer
  than four sets).
* ``WIDTH`` is 0, above ``MAX_WIDTH`` or not a multiple of 16, or
  ``HEIGHT`` is 0 or above ``MAX_HEIGHT``.
* ``EXP_i`` for any i below E, ``RAW_STRIDE``, ``OUT`` or ``OUT_STRIDE`` is
  not a multiple of 256, or, with ``TEMPORAL`` set, ``PREV`` is not.
* ``RAW_STRIDE`` is below ``2 * WIDTH``, or ``OUT_STRIDE`` is below
  ``4 * WIDTH``.

A bad descriptor becomes an empty job. It reads and writes nothing, its
counts are 0, and its record carries ``CONFIG_ERROR``. Bases of exposures at
or above E, and ``PREV`` without ``TEMPORAL``, are not used. Every other
field value is legal.

Merge
~~~~~

Each pixel (x, y) is merged on its own from its raw values ``v_0`` to
``v_(E-1)``, with c its quad position and the parameters of the job's set.
All quantities are integers; ``>>`` is a shift toward minus infinity.

1. Linearize each exposure i:

   * ``d_i = max(v_i - BLACK_i[c], 0)`` (16 bits)
   * ``s_i = min((d_i * GAIN_i + 128) >> 8, 2^24 - 1)`` (24 bits)

2. Knee factor of each pair j from the longer exposure's raw value:

   * ``alpha_j = 0`` when ``v_j <= KNEE_j``, otherwise
     ``alpha_j = min(((v_j - KNEE_j) * SLOPE_j) >> 8, 256)`` (9 bits)

3. Blend the pairs in turn, longest first, with ``acc_0 = s_0``. For j from
   0 to E-2:

   * ``t_j = BASE_j + (s_(j+1) >> SHIFT_j)`` (25 bits; a shift of 24 or
     more gives 0)
   * pair j is a ghost when ``0 < alpha_j < 256`` and
     ``|s_(j+1) - acc_j| > t_j``. A ghost sets ghost bit j and replaces
     ``alpha_j`` by 256 when ``GHOST_POLICY`` is 1 and by 0 when it is 0.
   * ``acc_(j+1) = acc_j + ((alpha_j * (s_(j+1) - acc_j) + 128) >> 8)``

   The blend stays between its two inputs, and ``alpha_j`` of 0 and 256
   give ``acc_j`` and ``s_(j+1)`` exactly.

4. The merged value is ``acc = acc_(E-1)`` (``s_0`` when E is 1). The pixel
   is clipped when ``v_(E-1) >= SATURATION`` or when
   ``(d_(E-1) * GAIN_(E-1) + 128) >> 8`` is above ``2^24 - 1``.

Ghost bits of pairs at or above E-1 are 0.

Temporal denoise
~~~~~~~~~~~~~~~~

Without ``TEMPORAL`` the output value is ``acc`` and the motion index is 0.
With it, p is the previous frame's value at the same pixel and:

1. ``e = acc - p`` and ``q = min(|e| >> DIFF_SHIFT, 255)`` (8 bits).
2. ``M`` is the sum of q over the 3x3 window centred on the pixel (12
   bits). A window position outside the frame takes the nearest pixel in
   the frame: the edge is repeated at all four borders, so a frame of
   height 1 uses its one row three times and the columns at x = -1 and
   x = ``WIDTH`` repeat columns 0 and ``WIDTH - 1``.
3. ``msb(p)`` is the position of the highest set bit of p, 0 for p of 0 or
   1. The motion index is
   ``kidx = min(M >> MOTION_SHIFT[msb(p)], 15)``, so the same motion
   counts less in bright regions, where shot noise is larger.
4. The output value is
   ``out = p + ((BLEND[kidx] * (acc - p) + 128) >> 8)``, which lies between
   p and acc.

The ghost and clipped bits of the word are those of the merge at the same
pixel. Flags read from the previous frame are ignored.

Dead zone. The state of the filter is the output word itself, so it does
not move when ``-128 <= BLEND[kidx] * (acc - p) <= 127``, that is while
``|acc - p|`` is below about ``128 / BLEND[kidx]``. With merged noise of
about one LSB the filter then stalls rather than averages. Denoised jobs
must therefore run the longest exposure at a gain of at least 4.0 (1024),
which places two bits of the output below the raw LSB; a scene spanning
2^20 raw then peaks at 2^22.

Ordering
--------

* Jobs are dispatched, read, written and retired in push order, and each
  has exactly one completion record, in the same order.
* Each dispatched job holds one of 8 completion entries from dispatch until
  its record is popped, and dispatch waits while none is free.
* Within a job, output row r is written only after every read of row r of
  the previous frame has returned, so ``OUT`` may equal ``PREV``.
* Across jobs, the reads of a job may start before an earlier job has
  written its output. A job that reads what an earlier job writes, or
  writes what an earlier job still reads, must carry ``BARRIER``: it is
  dispatched, and its reads start, only when every earlier job has retired.
  Jobs after it are not held. The temporal denoise of one camera, whose
  previous frame is the output of the job before, is the common case.
* A write to a parameter set never changes a job that names it, because
  the set is locked from the push to the retirement.

Errors
------

=======================================  =====================================================
Condition                                Response
=======================================  =====================================================
push into a full descriptor queue        dropped, ``ERROR.QUEUE_OVERFLOW``
bad descriptor                           empty job, retires in order with ``CONFIG_ERROR``
                                         and ``ERROR.CONFIG``, no memory traffic
write to a locked parameter set          SLVERR, ``ERROR.LOCKED``, set unchanged
read response other than OKAY            ``READ_ERROR``, output written as an exact prefix,
                                         ``ERROR.READ``
write response other than OKAY           ``WRITE_ERROR`` and ``ERROR.WRITE``, the job's other
                                         writes still go out, later jobs unaffected
unmapped register                        SLVERR, read data 0, no effect
=======================================  =====================================================

Queue overflow. Fullness is judged on ``DESC_COUNT`` just before the clock
edge of the push's response, so a dispatch at the same edge does not make
room.

Read errors. A read burst is failed when any of its beats has a response
other than OKAY. The job's remaining reads are still issued and their data
are dropped. Groups are the 8-pixel pieces of a row (columns 8g to 8g + 7),
and a group reads a burst when any of its pixels' raw values or previous
values come from it. Let (G, R) be the first group in raster order that
reads a failed burst. The job's input then counts as received for every
group before (G, R) in raster order and for none from it on, and the job
writes output group (g, r) exactly when r is below ``HEIGHT - 1`` and group
``(min(g + 1, WIDTH / 8 - 1), r + 1)`` was received. This holds with and
without ``TEMPORAL``. Every word written is the one the job would have
written without the error, the words form a raster-order prefix of the
frame that ends on a group boundary, and nothing after it is written. The
last row of the frame is never written by a job with a read error. The
job's counts cover the words written, and it retires after the response to
its last write.

Reset
-----

Reset is synchronous and takes the whole block: while ``rst_n`` is low at a
clock edge, every queue, job and register returns to its reset value, and
every ``valid`` and ``ready`` output and ``irq`` are low, so no port accepts
a transfer. Transfers in progress at the reset are abandoned. In the first
cycle with ``rst_n`` high every port may accept a transfer.

Performance
-----------

Measured from the first read request to the completion record, with
12-bit pixels, 1,024 x 256 frames and no write backpressure:

* E = 2 without temporal denoise: at least 7.2 pixels a cycle at 120 and at
  253 cycles of read latency.
* E = 3 with temporal denoise: at least 2.9 pixels a cycle at 120 and at
  253 cycles of read latency. E = 4 with temporal denoise at 253 cycles: at
  least 2.4.
* A job completes within ``WIDTH / 8 + 272`` cycles of its last read beat
  (400 at 1,024 pixels) at 120 cycles of read and write latency, for every
  E, with and without temporal denoise. The bound is for a job that runs
  alone in the block.
