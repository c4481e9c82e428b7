csw_ccl_regs design notes
=========================

csw_ccl_regs is the software face of Coswig-CCL. It holds the AXI4-Lite
slave, the descriptor shadow registers, the 8-entry descriptor queue, the
descriptor check, the dispatcher, the 8-entry completion queue, the sticky
errors and ``irq``. It has two modules of its own:

* ``csw_ccl_regs``: the register map, ``IRQ_ENABLE``, dispatch, the
  completion record, sticky errors, the interrupt and the read multiplexer.
* ``csw_ccl_regs_queue``: the descriptor shadow registers, their decode and
  the descriptor check.

The channel logic, the byte merge and the two queues are the common modules
that csw_regs in Coswig-HIST uses too, each with its own notes:
``csw_axil_slave`` (instance ``u_slave``), ``csw_byte_merge`` and
``csw_desc_queue`` (in csw_ccl_regs_queue) and ``csw_done_queue``
(instance ``u_done``).

Software sees the register map through ``include/csw_ccl_regs.h``.

Ports
-----

=============================  ====  ==========  ===============================================
Port                           Dir   Width       Use
=============================  ====  ==========  ===============================================
``s_axil_*``                   --    32          register slave, 12-bit addresses
``irq``                        out   1           level interrupt, registered
``job_push``                   out   1           dispatch strobe, one cycle per job
``job_*`` fields               out   see notes   job context of the microarchitecture notes,
                                                 held from the candidate register
``fetch_job_ready``,           in    1 each      context FIFO room in each unit; all four must
``runs_job_ready``,                              be high for ``job_push``
``walk_job_ready``,
``out_job_ready``
``labels_init_done``           in    1           label pool filled after reset
                                                 (``STATUS.INIT_DONE``)
``retire_valid``               in    1           the oldest dispatched job retires
``retire_read_error``,         in    1 each      the retiring job's flags
``retire_write_error``,
``retire_label_overflow``,
``retire_capacity``
``retire_found``,              in    24 each     the retiring job's counts
``retire_written``,
``retire_filtered``
=============================  ====  ==========  ===============================================

``AXI_DATA_WIDTH`` is accepted for uniformity with the other units and not
used, because records are 64 bytes on any bus. ``LANES``, ``LABELS``,
``MAX_WIDTH`` and ``MAX_HEIGHT`` appear in ``CAPS0`` and ``CAPS1``, and
the last two bound the descriptor check.

Register slave
--------------

The slave is csw_axil_slave. It takes one write and one read at a time.
AW and W each have a holding register, so either may arrive first. A write takes effect at the
clock edge after both are held and no write response is waiting, and
``bvalid`` rises at that same edge. AW and W of the next write are accepted
while a response waits, but the write itself waits until the response is
taken. A read is registered one cycle after AR is accepted and returns the
state after the edge that accepted AR, so a read sees a write exactly when
the write's ``bvalid`` rose at or before that edge. ``arready`` is low while
a read response waits.

* Only address bits 11:2 are decoded, so a byte address selects its word.
  ``awprot`` and ``arprot`` are ignored.
* Unmapped words answer SLVERR with read data 0 and change nothing.
* Every ready and valid output, and ``job_push``, is gated with ``rst_n``,
  so nothing is accepted or offered in any cycle in which ``rst_n`` is low.
  The holding registers are cleared by the first edge that samples
  ``rst_n`` low. In the first cycle after ``rst_n`` rises, ``awready``,
  ``wready`` and ``arready`` are therefore high, and an access offered in
  that cycle completes its handshake at the first edge that samples
  ``rst_n`` high. A write takes effect one edge later and a read returns
  data one edge later, as at any other time.

csw_ccl_regs decodes the global registers, ``DESC_PUSH``, ``DONE_POP`` and
the four completion words itself. Every other held address goes to
csw_ccl_regs_queue, which decodes the ten descriptor words and reports a hit.
An address that neither module claims answers SLVERR.

Descriptor queue and check
--------------------------

A push copies the shadow registers (228 bits) into csw_desc_queue. The
queue is eight entries of flops (1,824 bits), below the size that goes to a
RAM macro. The head entry is checked as it is copied into the candidate
register, and the candidate and its verdict drive the ``job_*`` wires until
dispatch. The candidate stays in the queue until then, so ``DESC_COUNT``
counts it and the queue never holds more than eight descriptors.

The check rejects a descriptor when ``WIDTH`` is 0 or above ``MAX_WIDTH``,
``HEIGHT`` is 0 or above ``MAX_HEIGHT``, ``FORMAT`` is not 0 and bit 0 of
``SRC`` or ``STRIDE`` is set, or any of bits 5:0 of ``DST`` is set. These
are five 16-bit compares and a few OR gates on the queue read multiplexer,
well inside one cycle. A rejected descriptor is dispatched like any other
with ``job_empty`` high, and its completion entry carries the configuration
error from dispatch on.

=====  ==========  ==============================================================
Cycle  Stage       Work
=====  ==========  ==============================================================
0      dispatch    ``job_push`` high, head popped, candidate freed at the edge
1      load        next head and its verdict copied into the candidate register
2      dispatch    ``job_push`` may be high again
=====  ==========  ==============================================================

Dispatch therefore runs at one job every two cycles at most. A push
reaches the candidate one cycle after the edge at which it takes effect.

Synthesized alone with the shipped parameters at the slow corner
(``make synth SYNTH_UNITS=csw_ccl_regs SYNTH_BUILDS=ccl`` on commit
``db1fe49``), the unit has
10,885 cells and meets the clock with 917 ps of slack. Its worst path runs
from the ``fetch_job_ready`` input to the ``job_push`` output.

Dispatch
--------

``job_push`` is combinational from the candidate state, the completion
queue and the four readies. It is high when a candidate is loaded,
``labels_init_done`` is high, a completion entry is free and every unit is
ready. The readies depend only on the units' own FIFO levels, so there is no
loop through ``job_push``. Every ``job_*`` field comes straight from the
candidate register, and ``job_empty`` is the registered verdict.

Completion and errors
---------------------

The entries are a csw_done_queue. An entry is reserved at dispatch with the
tag and the configuration error, filled at retirement with the other four flags and the
three counts, and freed by a pop. At most eight jobs lie between dispatch
and pop, so csw_ccl_out never has to wait to retire. ``retire_valid``
makes the oldest pending entry the newest record behind ``DONE_HEAD`` and
sets the matching ``ERROR`` bits. ``CAPACITY`` sets no ``ERROR`` bit. A
retirement with no job pending cannot happen in a correct block. It is
dropped, and the checker flags it.

Where requests meet in one cycle, the unit does this:

* W1C and a new error: the W1C mask is applied first and the new errors are
  set after it, so a bit set again in the cycle of its clear stays set.
* Push and dispatch: both take effect. With eight descriptors queued the
  push is dropped and sets ``QUEUE_OVERFLOW``, even though the dispatch
  frees an entry at the same edge.
* Pop and retirement: a pop acts on the records visible before its cycle,
  so a pop with no record waiting is ignored even when the first record
  retires in that cycle.

The four completion words read 0 while no record waits. ``irq`` is
registered from the enabled conditions and follows them by one cycle.

Verification
------------

The unit testbench (``dv/units/ccl_regs``) drives the slave with random AW
and W order and random valid and ready delays, and a downstream model that
retires jobs in order after random delays with random flags and counts and
raises ``labels_init_done`` some cycles after each reset. A cycle monitor
keeps a reference model written from the interface specification. It
applies the events of every clock edge in the specified order, compares
every read with the state after the accepting edge, checks ``irq`` every
cycle, checks each ``job_push`` against the dispatch rules and every field
against the pushed descriptor, and fails when dispatch is allowed for four
cycles without a push. The monitor takes the cycle of a write's effect from
the slave's internal write strobe.

=========================  ==============================================================
Test                       Content
=========================  ==============================================================
``ccl-regs-access``        reset values, random RW writes with random strobes, all ones and
                           all zeros in every RW register (reserved bits), RO writes, WO
                           reads, fixed and random unmapped words, byte addresses, pushes
                           and pops without a strobe
``ccl-regs-queue``         eight pushes before ``INIT_DONE``, a ninth dropped, W1C,
                           repeated pushes of unchanged descriptor registers, pushes racing
                           dispatch
``ccl-regs-dispatch``      each ready low alone, ``INIT_DONE`` low, eight unpopped records,
                           a full queue dispatched at one job every two cycles, random
                           readies
``ccl-regs-check``         every rule alone and its legal neighbour (``MAX_WIDTH``,
                           ``MAX_WIDTH + 1``, 65,535, each alignment, ``DST`` bits 0, 5
                           and 6), random descriptors
``ccl-regs-done``          retire and pop order with counts, W1C against the retirement
                           that sets the bit again, pop against retirement with one and
                           with no record waiting, push against dispatch with a free and
                           with a full queue, read and write of one register, interrupt
                           enables; each race is counted and the test fails if it never
                           lands on one edge
``ccl-regs-reset``         reset with jobs queued, in flight and records waiting, reset in
                           each phase of a write and a read, a write, a read and a push in
                           the first cycle after reset, pushes before ``INIT_DONE``
``ccl-regs-random``        400 random register operations under random readies
``ccl-regs-check-small``   the check test with ``MAX_WIDTH`` 32 and ``MAX_HEIGHT`` 20
``ccl-regs-reset-small``   the reset test with ``LABELS`` 8
``ccl-regs-overlap``       writes offered while the last write response waits, with
                           ``bready`` held low, reads alongside, and a register written
                           twice with a read between the two effects
=========================  ==============================================================

The driver of the slave, with its checks that ``bvalid`` and ``rvalid``
are held until taken, is ``csw_register_unit_driver`` in
``dv/common/csw_register_pkg.sv``, shared with the HIST register testbench.

The bound checker ``csw_ccl_regs_checker`` asserts a low ``job_push`` in
reset, SLVERR data, dispatch gating, a single-cycle ``job_push``, no full job from a descriptor with a zero size or
a misaligned base, a stable context before dispatch, the bounds of both
queues, a push into a full queue dropped, no retirement without a pending
job, sticky ``ERROR`` bits and the interrupt timing. It also covers push
with dispatch, push into a full queue with dispatch, and W1C with
retirement. The checkers of the common modules are bound inside the unit
and assert the channel rules, the descriptor queue and the completion queue
(see their notes).

Equivalence
-----------

The slave, the byte merge and the two queues moved to ``rtl/common`` after
commit ``304c254``, and the ``VERSION`` register was then set to 1.0.
``make regs-equiv`` synthesizes csw_ccl_regs of that commit, with its
``VERSION`` set to 1.0 and nothing else changed, and proves the current RTL
equal to that netlist with the equivalence checker, after both designs have
held ``rst_n`` low for two cycles. The checker pairs the registers itself,
not by name. It was proved on commit ``6d7ea40`` in 938 s, synthesis
included.
