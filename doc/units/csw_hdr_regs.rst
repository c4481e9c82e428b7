csw_hdr_regs design notes
=========================

csw_hdr_regs is the software face of Coswig-HDR. It holds the AXI4-Lite
slave, the descriptor staging registers and their check, the 8-entry
descriptor queue, the dispatcher with its barrier, the 8-entry completion
queue, the four parameter sets with their lock counts, the sticky errors and
``irq``. It has three modules of its own:

* ``csw_hdr_regs``: the global registers, dispatch, the completion record,
  sticky errors, the interrupt and the read multiplexer.
* ``csw_hdr_regs_queue``: the staging registers, their decode, the
  descriptor check and the queue with its candidate.
* ``csw_hdr_regs_sets``: the parameter set registers, their packed output
  and the lock counts.

The channel logic, the byte merge and the two queues are the common modules
of ``rtl/common`` that the HIST and CCL register units use too:
``csw_axil_slave`` (``u_slave``), ``csw_byte_merge``, ``csw_desc_queue``
(in csw_hdr_regs_queue) and ``csw_done_queue`` (``u_done``). The register
map is the one of the HDR interface specification, section Register map.
Software sees it through ``include/csw_hdr_regs.h``.

Ports
-----

=============================  ====  ==========  ===============================================
Port                           Dir   Width       Use
=============================  ====  ==========  ===============================================
``s_axil_*``                   --    32          register slave, 12-bit addresses
``irq``                        out   1           level interrupt, registered, low in reset
``job_push``                   out   1           dispatch strobe, one cycle per job
``job_bad``                    out   1           the descriptor failed its check
``job_*`` fields               out   see top     descriptor fields, held from the candidate
                                                 register
``fetch_job_ready``,           in    1 each      context room in the fetch and output units,
``out_job_ready``                                both must be high for ``job_push``
``param_sets``                 out   780 a set   packed sets, set s at ``[s * 780 +: 780]``
``retire_valid``               in    1           the oldest dispatched job retires
``retire_read_error``,         in    1 each      the retiring job's flags
``retire_write_error``
``retire_ghost``,              in    25 each     the retiring job's counts
``retire_clipped``,
``retire_motion``
=============================  ====  ==========  ===============================================

``LANES``, ``EXPOSURES``, ``PARAM_SETS``, ``MAX_WIDTH`` and ``MAX_HEIGHT``
appear in ``CAPS0`` and ``CAPS1``. The last four also bound the check.

Register slave
--------------

The slave takes one write and one read at a time, with AW and W in either
order. A write takes effect at the edge at which ``bvalid`` rises, and a
read returns the state after the edge that accepted AR. Only address bits
11:2 are decoded. csw_hdr_regs decodes the global words, ``DESC_PUSH``,
``DONE_POP`` and the completion words itself. The staging words go to
csw_hdr_regs_queue and the set windows (word addresses 0x100 to 0x17F) to
csw_hdr_regs_sets, and each reports a hit. An address that nobody claims
answers SLVERR with data 0.

Every ready and valid output, ``job_push`` and ``irq`` are gated with
``rst_n``, so nothing is offered or accepted while ``rst_n`` is low. In the
first cycle after ``rst_n`` rises, ``awready``, ``wready`` and ``arready``
are high.

Staging registers and check
---------------------------

The staging registers are flops that a push copies into csw_desc_queue
together with one verdict bit. The entry is 340 bits with four exposures,
so the queue is 2,720 bits of flops.

The check runs on the staging registers in the cycle of the push. They
cannot change in that cycle, because the slave performs one write at a
time, so the verdict belongs to exactly the copied descriptor. This keeps
the two stride compares (24 bits against twice and four times the width)
off the dispatch path, which then sees only the registered bit. A
descriptor is bad when any of these holds:

* E is 0 or above ``EXPOSURES``, or ``FORMAT`` is above 3.
* ``SET`` is not below ``PARAM_SETS``. This cannot happen in the shipped
  build, where ``SET`` has two bits and there are four sets.
* ``WIDTH`` is 0, above ``MAX_WIDTH`` or not a multiple of 16, or
  ``HEIGHT`` is 0 or above ``MAX_HEIGHT``.
* Bits 7:0 of ``EXP_i`` for any i below E, of either stride or of ``OUT``
  are not 0, or bits 7:0 of ``PREV`` are not 0 with ``TEMPORAL`` set.
* ``RAW_STRIDE`` is below ``2 * WIDTH`` or ``OUT_STRIDE`` below
  ``4 * WIDTH``.

Dispatch
--------

The queue head is copied into the candidate register one cycle after the
queue becomes non-empty or the previous candidate leaves, so dispatch runs
at one job every two cycles at most. ``job_push`` is high when a candidate
is loaded, a completion entry is free and both units are ready. A candidate
with ``BARRIER`` also waits until ``STATUS.BUSY`` is clear, that is until
every dispatched job has retired. Jobs behind a barrier stay in the queue
behind it. ``job_push`` is combinational from the candidate state, the
completion queue and the two readies.

At dispatch the completion entry is reserved with the tag, the verdict and
the set index. The retirement reads the set index back from the entry to
lower the right lock count.

Parameter sets and locks
------------------------

Each set is one 780-bit register laid out as the ``CSW_HDR_SET_*`` offsets
of ``csw_hdr_defs.vh``, and ``param_sets`` is these registers side by side.
A write goes through the byte merge against the current word view and is
stored field by field. A ``BLEND`` entry of the merged word above 256 is
stored as 256, so a byte write that only changes bit 8 or the low byte is
clamped too. Offset 0x5C of a window is unmapped.

Each set has a 5-bit count of pushed jobs that name it and have not
retired. At most eight are queued and eight in flight, so the count stays
within 16. A push accepted into the queue raises the count of its set, and
a dropped push raises nothing. A retirement lowers the count of the set
kept in its completion entry. When both fall on one edge for the same set
the count is unchanged.

A write to a mapped word of a set whose count is not 0 answers SLVERR, sets
``ERROR.LOCKED`` and changes nothing. The count is taken in the cycle of
the write, before the edge, so a write that meets the last retirement of
its set on one edge is still refused. Reads of a set always answer OKAY.

Completion and errors
---------------------

The entries are a csw_done_queue, reserved at dispatch, filled at
retirement with both error flags and the three counts, and freed by a pop.
At most eight jobs lie between dispatch and pop, so csw_hdr_out never waits
to retire. A retirement with no job in flight is dropped, and the checker
flags it. The completion words read 0 while no record waits.

Where requests meet in one cycle, the unit does this:

* W1C and a new error: the W1C mask is applied first and the new errors are
  set after it, so a bit set again in the cycle of its clear stays set.
* Push and dispatch: both take effect. With eight descriptors queued the
  push is dropped and sets ``QUEUE_OVERFLOW``, even though the dispatch
  frees an entry at the same edge.
* Pop and retirement: a pop acts on the records visible before its cycle.
* Set write and retirement: the write is judged against the count before
  the edge, as above.

``irq`` is registered from the enabled conditions and follows them by one
cycle.

Timing
------

Synthesized alone with the shipped parameters at the slow corner
(``make synth SYNTH_UNITS=csw_hdr_regs SYNTH_BUILDS=hdr`` on commit
``fa3d960``), the unit has 30,334 cells and meets the clock with 886 ps of
slack. Its worst path runs from the ``out_job_ready`` input to the
``job_push`` output, under the port budgets of the SDC. The design read
check of the unit alone finds no latch, loop, or undriven or multiply
driven net.

Verification
------------

The unit testbench (``dv/units/hdr_regs``) drives the slave with random AW
and W order and random valid and ready delays, and a downstream model that
retires jobs in order after random delays with random flags and counts. A
cycle monitor keeps a reference model written from the interface
specification. It applies the events of every edge in the specified order,
compares every read with the state after the accepting edge and every write
response with the state at the write's edge, checks ``irq`` every cycle and
``param_sets`` against a packing of the written registers every cycle,
checks each ``job_push`` against the dispatch rules and every field against
the pushed descriptor, and fails when dispatch is allowed for four cycles
without a push. The monitor takes the cycle of a write's effect from the
slave's internal write strobe.

=========================  ==============================================================
Test                       Content
=========================  ==============================================================
``hdr-regs-access``        reset values, random RW writes with random strobes to the
                           staging registers and every set word, all ones and all zeros
                           (reserved bits), RO writes, WO reads, fixed and random unmapped
                           words with the set window hole, ``BLEND`` clamping by whole
                           words and by bytes, byte addresses, push and pop without strobe
``hdr-regs-queue``         eight pushes with dispatch held, a ninth dropped, W1C,
                           repeated pushes of unchanged staging registers, pushes racing
                           dispatch
``hdr-regs-dispatch``      each ready low alone, eight unpopped records, a barrier held
                           behind three jobs in flight and released by the last
                           retirement, an idle barrier, a full queue dispatched at one job
                           every two cycles, random readies
``hdr-regs-check``         every rule alone next to its legal neighbour (E, ``FORMAT``,
                           width and height limits, width alignment, each base, ``PREV``
                           with and without ``TEMPORAL``, unused bases, strides equal to
                           and one burst below a row), random descriptors
``hdr-regs-lock``          refused writes to each locked set with reads and the hole, free
                           sets, a set locked while queued and while dispatched and written
                           after its retirement, sixteen jobs on one set, a set write
                           swept against its last retirement, random set traffic
``hdr-regs-done``          retire and pop order with counts, W1C against the retirement
                           that sets the bit again, pop against retirement, push against
                           dispatch with a free and a full queue, read and write of one
                           register, interrupt enables with ``ERROR.LOCKED`` alone
``hdr-regs-reset``         reset with jobs queued, in flight, sets locked and records
                           waiting, reset in each phase of a write, a set write and a read,
                           a write, a set write, a read and a push in the first cycle
                           after reset, a set write in the first cycle after a reset that
                           cleared its lock
``hdr-regs-random``        500 random register operations under random readies
``hdr-regs-check-small``   the check test with ``MAX_WIDTH`` 64, ``MAX_HEIGHT`` 20,
                           ``EXPOSURES`` 2 and ``PARAM_SETS`` 2
``hdr-regs-lock-small``    the lock test with the same parameters
``hdr-regs-overlap``       writes offered while the last write response waits, with
                           ``bready`` held low, reads alongside, a register written
                           twice with a read between the two effects, and set writes
                           right behind a push that locks the set
=========================  ==============================================================

The races that the done and lock tests sweep are counted, and a test fails
if its race never lands on one edge. All ten tests pass with the
simulator, each on its fixed seed.

The bound checker ``csw_hdr_regs_checker`` asserts that responses are held
with stable data until taken, that a write response comes only after both
address and data and a read response only after an address, SLVERR data 0,
``job_push`` only with both readies, a free entry and a candidate, never a
barrier job with a job in flight, a single-cycle ``job_push``, no good job
from a descriptor that breaks a rule, a stable context before dispatch, both
queue bounds, a push into a full queue dropped, no retirement without a job
in flight, lock counts within 16 that move only by push and retirement and
never wrap, a locked set that never changes, ``BLEND`` entries within 256, a
refused set write answered SLVERR with ``ERROR.LOCKED``, sticky ``ERROR``
bits, ``irq`` low in reset and its timing. The checkers of the common
modules are bound inside the unit as well.

The reset and random tests start every state bit of the unit at a random
value. The same testbench was also built in Verilator with assertions on
and passed all eight scenarios at the shipped parameters, on seed 51 and
without the random start. There, properties written with ``$past`` and
``$stable`` on the per-set slices failed in every cycle although the sets
behaved, so the lock step and the locked set are checked against copies
registered in the checker.

Not run on this unit yet: the coverage build, formal proofs, the mutant
table, gate-level simulation, layout and equivalence.
