csw_done_queue design notes
===========================

csw_done_queue holds the completion entries of both register units. An
entry is reserved at dispatch, filled at retirement in dispatch order, and
freed when software pops its record. The fields are two packed vectors,
one written at dispatch and one at retirement, so each unit keeps its own
record layout and error bits.

Ports
-----

=========================  ====  =================  ==============================================
Port                       Dir   Width              Use
=========================  ====  =================  ==============================================
``alloc``                  in    1                  reserve an entry for a dispatched job
``alloc_fields``           in    ``ALLOC_WIDTH``    fields known at dispatch
``entry_free``             out   1                  fewer than ``DEPTH`` entries reserved
``retire_valid``           in    1                  the oldest job in flight retires
``retire_fields``          in    ``RETIRE_WIDTH``   fields known at retirement
``retire_accept``          out   1                  the retirement is taken
``retire_alloc_fields``    out   ``ALLOC_WIDTH``    dispatch fields of the oldest job in flight
``pop``                    in    1                  free the head record
``done_count``             out   log2(DEPTH)+1      records waiting for a pop
``busy``                   out   1                  a job is in flight
``head_valid``             out   1                  a record waits
``head_alloc_fields``      out   ``ALLOC_WIDTH``    the head record, 0 when none waits
``head_retire_fields``     out   ``RETIRE_WIDTH``   the head record, 0 when none waits
=========================  ====  =================  ==============================================

============  =====  ==================================  ================================================
Unit          DEPTH  Dispatch fields                     Retirement fields
============  =====  ==================================  ================================================
csw_regs      16     tag, private path, configuration    read error, write error, bin overflow
                     error
csw_ccl_regs  8      tag, configuration error            read error, write error, label overflow,
                                                         capacity, found, written, filtered
============  =====  ==================================  ================================================

Operation
---------

Three pointers one bit wider than the index (allocation, retirement and
pop) give the occupancy by subtraction: reserved entries from allocation
to pop, jobs in flight from allocation to retirement, and records from
retirement to pop. ``alloc`` is taken only when ``entry_free``, and both
units dispatch only then, so at most ``DEPTH`` jobs lie between dispatch
and pop.

* A retirement with no job in flight is a fault upstream and is dropped
  (``retire_accept`` low). Each unit's checker flags it.
* A pop acts only on a record that was visible before its cycle, so a pop
  in the cycle in which the first record retires is ignored.
* ``retire_alloc_fields`` lets a unit set an error from a dispatch field at
  retirement, as both units do for the configuration error.

The entry fields are not reset. They are read only behind the pointers,
which are, and the head outputs are forced to 0 when no record waits.

Verification
------------

``csw_done_queue_checker`` (``dv/checkers``) is bound to every instance. It
keeps a reference queue and asserts the occupancy outputs against it,
allocation only into a free entry, retirement taken exactly when a job is
in flight, retirement meeting the oldest dispatch fields, the head record
in order, and an empty head that reads 0.

``regs-common-queues`` drives a 4-entry queue with random allocation,
retirement (also with nothing in flight) and pops (also with no record)
against a reference queue, with resets in mid traffic. The two register
unit testbenches test completion order, races of pop with retirement and
the record words in each unit.
