csw_desc_queue design notes
===========================

csw_desc_queue is the descriptor queue of both register units. A push
copies a whole descriptor (the unit's shadow registers, packed) into a
queue of flops. The head is copied into a candidate register, which drives
the job context until the unit dispatches it. The descriptor fields, their
check and the dispatch conditions stay in the unit.

Ports
-----

=====================  ====  =================  ================================================
Port                   Dir   Width              Use
=====================  ====  =================  ================================================
``push``               in    1                  copy ``push_entry`` in, dropped when full
``push_entry``         in    ``ENTRY_WIDTH``    descriptor to queue
``dispatch``           in    1                  the candidate is dispatched at the coming edge
``push_dropped``       out   1                  ``push`` while full
``queue_full``         out   1                  ``DEPTH`` entries held
``queue_count``        out   log2(DEPTH)+1      entries held, the candidate included
``head_entry``         out   ``ENTRY_WIDTH``    the oldest entry, valid when the count is not 0
``candidate_load``     out   1                  the head is copied into the candidate at the
                                                coming edge
``candidate_valid``    out   1                  the candidate holds the head
``candidate_entry``    out   ``ENTRY_WIDTH``    the candidate
=====================  ====  =================  ================================================

=========================  =======  ==========  =======  ===========
Unit                       DEPTH    ENTRY       LOW      Flops
=========================  =======  ==========  =======  ===========
csw_regs (HIST)            16       337         241      5,392
csw_ccl_regs (CCL)         8        228         228      1,824
=========================  =======  ==========  =======  ===========

Operation
---------

The candidate stays in the queue until it is dispatched, so the count and
the full test include it and a unit never holds more than ``DEPTH``
descriptors. A push while full is dropped, even when the candidate is
dispatched in the same cycle, and ``push_dropped`` tells the unit to set
its queue overflow error. ``candidate_load`` is high when no candidate is
held and the queue is not empty. At that edge the head is copied into the
candidate, so a push reaches the candidate one cycle after the edge at
which it takes effect, and the next head follows one cycle after a
dispatch. ``dispatch`` must only be high with ``candidate_valid``.

csw_regs starts its multi-cycle descriptor check on the cycle after
``candidate_load``. csw_ccl_regs checks ``head_entry`` as it is loaded and
registers the verdict beside the candidate.

An entry wider than ``LOW_WIDTH`` is held in two arrays, the low
``LOW_WIDTH`` bits and the rest, because synthesis keeps an array in flops
only up to 4,096 bits and maps a larger one to a RAM macro. csw_regs splits
its entry at the frequency pairs. The storage and the candidate are not
reset. They are read only behind the count and ``candidate_valid``, which
are.

Verification
------------

``csw_desc_queue_checker`` (``dv/checkers``) is bound to every instance. It
asserts the count bound, a count that moves by accepted pushes minus
dispatches, the full flag and dropped pushes, dispatch only with a
candidate, a candidate only with a non-empty queue and loaded exactly when
none is held, a candidate that stays unchanged until dispatch, and
candidates in push order against its own copy of the queue.

``regs-common-queues`` drives a 4-entry queue with a 20-bit entry split at
12 bits against a reference queue, in phases that keep it full, half full
and nearly empty, with a reset in mid traffic after each phase. The two
register unit testbenches test the queue in each unit.
