csw_regs design notes
=====================

csw_regs is the block's software face. It holds the AXI4-Lite slave, the
descriptor shadow registers, the 16-entry descriptor queue, the descriptor
check, the dispatcher, the 16-entry completion queue, the sticky errors and
``irq``. The RTL is split into three modules of its own:

* ``csw_regs``: the register map, the global registers, dispatch, the
  completion record, sticky errors and the interrupt.
* ``csw_regs_queue``: the descriptor shadow registers and their decode.
* ``csw_regs_check``: the field rules and the bin-count product.

The channel logic, the byte merge and the two queues are common modules
that csw_ccl_regs in Coswig-CCL uses as well, each with its own notes:
``csw_axil_slave`` (instance ``u_slave``), ``csw_byte_merge`` (one in
csw_regs and one in csw_regs_queue), ``csw_desc_queue`` (in csw_regs_queue)
and ``csw_done_queue`` (instance ``u_done``).

Software sees the register map through ``include/csw_regs.h``.

Ports
-----

=============================  ====  ==========  ===============================================
Port                           Dir   Width       Use
=============================  ====  ==========  ===============================================
``s_axil_*``                   --    32          register slave, 12-bit addresses
``irq``                        out   1           level interrupt, registered
``job_push``                   out   1           dispatch strobe, one cycle per job
``job_*`` fields               out   see notes   job context, held from registers
``fetch_job_ready`` and the    in    1 each      context FIFO room in each unit; all four must
index, private, out readies                      be high for ``job_push``
``bins_init_done``             in    1           bins cleared after reset
``private_init_done``          in    1           private arrays cleared after reset
``set_release``                in    1           set read out and cleared
``set_release_id``             in    1           which set
``retire_valid``               in    1           oldest job in flight has retired
``retire_read_error``,         in    1 each      the retiring job's flags
``retire_write_error``,
``retire_overflow``
=============================  ====  ==========  ===============================================

Register slave
--------------

The slave is csw_axil_slave. It takes one write and one read at a time.
AW and W each have a holding register, so either may arrive first. A write takes effect at the
clock edge after both are held and no write response is waiting, and
``bvalid`` rises at that same edge. AW and W of the next write are accepted
while a response waits, but the write itself waits for the response to be
taken. A read is registered one cycle after AR is accepted and returns the
state after the edge that accepted AR. ``arready`` is low while a read
response waits.

* Only address bits 11:2 are decoded, so a byte address selects its word.
  ``awprot`` and ``arprot`` are ignored.
* Unmapped words answer SLVERR with read data 0 and change nothing.
* Every ready and valid output is gated with ``rst_n``, so nothing is
  accepted or offered while reset is low, even in the first reset cycle.

csw_regs decodes the global registers, ``DESC_PUSH``, ``DONE_HEAD`` and
``DONE_POP`` itself. Every other held write and read address goes to
csw_regs_queue, which decodes the descriptor words and pairs and reports a
hit. An address that neither module claims answers SLVERR.

Descriptor queue and check
--------------------------

csw_regs_queue takes the write and read path of the descriptor words from
the slave, and the push and dispatch strobes from csw_regs. It returns the
queue state and the candidate's fields.

==========================  ====  ==========  =============================================
Port                        Dir   Width       Use
==========================  ====  ==========  =============================================
``write_fire``              in    1           held write takes effect
``write_addr``              in    10          held write word address
``write_data``              in    32          held write data
``write_strb``              in    4           held write strobes
``write_hit``               out   1           ``write_addr`` is a descriptor word or pair
``read_addr``               in    10          held read word address
``read_hit``                out   1           ``read_addr`` is a descriptor word or pair
``read_data``               out   32          descriptor word at ``read_addr``, else 0
``push``                    in    1           ``DESC_PUSH`` written with a strobe set
``dispatch``                in    1           candidate dispatched (``job_push``)
``push_dropped``            out   1           push while the queue is full
``queue_full``              out   1           ``DESC_FULL``
``queue_count``             out   5           ``DESC_COUNT``
``candidate_valid``         out   1           candidate register holds the head
``check_start``             out   1           candidate loaded in the previous cycle
``candidate_*``             out   field       descriptor fields of the candidate
==========================  ====  ==========  =============================================

A push copies the shadow registers (337 bits) into csw_desc_queue. The
head entry is copied into a candidate register, checked, and drives the
``job_*`` wires until it is dispatched. It stays in the queue until then,
so ``DESC_COUNT`` counts it and the queue never holds more than 16
descriptors. The queue is held as two arrays in flops, the scalar fields
(241 bits an entry) and the pairs (96 bits), because synthesis maps an
array above 4,096 bits to a RAM macro. The byte merge of a descriptor write
takes the addressed word from a multiplexer on ``write_addr``, so one merge
serves every word and pair. Cycle numbers below count from a dispatch
cycle, with a second descriptor already queued.

=====  ==========  ==============================================================
Cycle  Stage       Work
=====  ==========  ==============================================================
0      dispatch    ``job_push`` high, head popped and candidate freed at the edge
1      load        next head copied into the candidate register
2      start       field rules registered, product cleared
3-10   product     two saturating shift-and-add passes, four bits a cycle
11     verdict     empty, private and value-bin count registered
12     ready       ``job_push`` may be high again
=====  ==========  ==============================================================

Dispatch therefore runs at one job every 12 cycles at most. The product
pass 0 forms ``TILES_X * TILES_Y`` (histogram) or ``M * P`` (spectral),
pass 1 multiplies by ``BINS`` or by 1. Each step adds four shifted copies of
the 13-bit operand to the accumulator shifted by four, an 18-bit sum. The
accumulator saturates at 8,191, which is above every limit it is compared
with, so a saturated product is always rejected.

The rules are those of the interface specification. In addition we fix
three points it leaves open:

* An empty job (bad descriptor) has ``job_private`` 0 and
  ``job_value_bins`` 0, and its record has ``PRIVATE`` 0.
* A push while ``DESC_COUNT`` is 16 is dropped and sets
  ``QUEUE_OVERFLOW``, even if the head is dispatched in that cycle.
* A pop counts only records visible before the cycle. A pop in the cycle
  that the first record retires is ignored.

Dispatch
--------

``job_push`` is combinational from the registered candidate state and the
four readies. It is high when the candidate is checked, ``STATUS.INIT_DONE``
is set, the job's set is free, a completion entry is free and every unit is
ready. All ``job_*`` fields come from the candidate and check registers,
except ``job_pairs`` (``PAIRS_M1 + 1``) and ``job_sweep_period``, which is
the ``SWEEP_PERIOD`` register itself, so its value in the ``job_push``
cycle is the one sampled.

Sets alternate 0, 1, 0, 1 from reset. A set is busy from its dispatch to
``set_release`` with its id. A completion entry is reserved at dispatch and
freed when its record is popped, so at most 16 jobs lie between dispatch
and pop.

Completion and errors
---------------------

The entries are a csw_done_queue. Each holds the tag, the path and the
configuration error from dispatch, and the read, write and overflow flags
from retirement.
``retire_valid`` fills the oldest pending entry, makes it the newest record
at ``DONE_HEAD``, and sets the matching ``ERROR`` bits. A retirement with no
job in flight is dropped, and the checker flags it. In one cycle a W1C
first clears ``ERROR`` bits, then new errors are set, so a bit set again in
the cycle of its clear stays set. ``irq`` is registered from the enabled
conditions and follows them by one cycle.

Verification
------------

The unit testbench (``dv/units/regs``) drives the slave with random AW and
W order, random valid and ready delays, and a downstream model that releases
sets and retires jobs in order after random delays with random flags. A
cycle monitor keeps a reference model written from the interface
specification. It applies the events of every clock edge in the specified
order, compares every read with the state after the accepting edge, checks
``irq`` every cycle, checks each ``job_push`` against the dispatch rules
and the expected check results, and fails when dispatch is allowed for 24
cycles without a push. The monitor takes the cycle of a write's effect from
the slave's internal write strobe, so the model sees it on the right edge.

=======================  ==============================================================
Test (large, small)      Content
=======================  ==============================================================
``regs-access-*``        reset values, random RW writes with random strobes, RO writes,
                         WO reads, fixed and random unmapped words, byte addresses
``regs-queue-*``         16 pushes before init, a 17th dropped, W1C, push without
                         strobe, init halves, pushes racing dispatch
``regs-dispatch-*``      each ready low alone, each init input alone, set release,
                         16 unpopped records, random readies
``regs-check-*``         every rule alone, ``T * B`` at and one above the shared bins,
                         power-of-two grids, spectral N 4 to 64, random descriptors
``regs-done-*``          retire and pop order, W1C, pop and push each meeting
                         retirement or dispatch on one edge (counted, and the test
                         fails if a race never lands on one edge), interrupt enables
``regs-reset-*``         reset with jobs queued and in flight, reset in each phase of
                         a write and a read, write and read in the first cycle after
                         reset
``regs-random-*``        400 random register operations under random readies
``regs-overlap-*``       writes offered while the last write response waits, with
                         ``bready`` held low, reads alongside, and a register written
                         twice with a read between the two effects
=======================  ==============================================================

The driver of the slave, with its checks that ``bvalid`` and ``rvalid``
are held until taken, is ``csw_register_unit_driver`` in
``dv/common/csw_register_pkg.sv``, which the CCL register testbench uses as
well.

The bound checker ``csw_regs_checker`` asserts a low ``job_push`` in reset,
SLVERR data, dispatch gating, set state, the completion bound, a stable
context before dispatch and the interrupt timing. The checkers of the
common modules are bound inside the unit and assert the channel rules, the
descriptor queue and the completion queue (see their notes).

The 14 tests run in ``make test`` and again under Verilator in
``make coverage``.

Equivalence
-----------

The slave, the byte merge and the two queues moved to ``rtl/common`` after
commit ``304c254``, a change meant to keep the unit's behaviour. We first
synthesized csw_regs of that commit with the parameters of each build and
asked the equivalence checker to prove the new RTL equal to that netlist
after both had held ``rst_n`` low for two cycles, as ``make regs-equiv``
does for csw_ccl_regs. The checker found no relation between the registers
of the two designs and gave no answer within 1,200 s for the large build,
nor within 3,600 s for either build on commit ``6d7ea40``.

``make regs-seq-equiv`` therefore compares the two RTL versions with the
open tools. Yosys writes both as AIGER with every register at 0, the reset
value of every reset register of the unit, and ABC's ``dsec`` proves them
equal for every input sequence, resets included. On commit ``622dc0c`` it
proved the large build in 1,055 s and the small build in 1,043 s. Run by
hand on csw_ccl_regs against a base whose ``VERSION`` was left at 0.1, the
same flow reports the difference.
