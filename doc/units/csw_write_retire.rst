csw_write_retire design notes
=============================

csw_write_retire keeps the write bursts and job ends of an output unit in
issue order and retires each job after the write responses of all its
bursts. It is shared by csw_ccl_out and csw_hdr_out. The job's summary (its
counts and flags) is one packed vector whose layout belongs to the unit, so
each unit keeps its own completion fields.

Parameters and ports
--------------------

=================  ==================================================
Parameter          Meaning
=================  ==================================================
``PENDING_DEPTH``  entries for bursts and job ends together
``JOB_DEPTH``      summaries of jobs whose end is queued
``SUMMARY_WIDTH``  bits of one summary
=================  ==================================================

======================  ====  =================  ===============================================
Port                    Dir   Width              Use
======================  ====  =================  ===============================================
``push_valid``          in    1                  a burst closes or a job ends, only while
                                                 ``push_ready``
``push_job_end``        in    1                  the entry is a job end, also needs
                                                 ``summary_ready``
``push_summary``        in    ``SUMMARY_WIDTH``  the job's summary, read with a job end
``push_ready``          out   1                  the pending queue has room
``summary_ready``       out   1                  the summary FIFO has room
``bresp``               in    2                  write response
``bvalid``              in    1                  write response valid
``bready``              out   1                  the head entry is a burst
``retire_now``          out   1                  the head job end leaves in this cycle
``retire_valid``        out   1                  registered ``retire_now``
``retire_write_error``  out   1                  a response of the job was not OKAY
``retire_summary``      out   ``SUMMARY_WIDTH``  the job's summary
======================  ====  =================  ===============================================

============  =============  =========  =============  ==========================================
Unit          PENDING_DEPTH  JOB_DEPTH  SUMMARY_WIDTH  Summary
============  =============  =========  =============  ==========================================
csw_ccl_out   32             8          75             read error, label overflow, capacity,
                                                       found, written, filtered
csw_hdr_out   32             8          76             read error, ghost, clipped, motion
============  =============  =========  =============  ==========================================

Operation
---------

The pending queue is a ``csw_fifo`` of one-bit entries, a burst or a job
end. A job end also pushes the summary into a second ``csw_fifo``. The unit
pushes at most one entry a cycle and only when there is room, so a job end
waits while either FIFO is full.

* ``bready`` is high while the head is a burst entry. A response pops it.
* A response other than OKAY sets the write error flag.
* A job end at the head pops itself and the summary in the same cycle
  (``retire_now``), latches the flag and the summary into the retirement
  registers and clears the flag. ``retire_valid`` is high one cycle later.

Because responses return in order and each job's bursts are queued ahead of
its end, the flag at a job end covers exactly the bursts of that job. A job
end never waits at the head, so a job with no bursts retires in the cycle
after the job before it. The unit's outstanding bursts are bounded by
``PENDING_DEPTH`` when bursts enter at their close, before their address
goes out.

``bready`` and ``retire_valid`` are gated with ``rst_n``. The FIFOs, the flag
and the retirement valid are reset. The retirement fields are not, because
they are read only with ``retire_valid``.

Verification
------------

``csw_write_retire_checker`` (``dv/checkers``) is bound to every instance.
It keeps its own queue of entry kinds and summaries and asserts pushes only
into room, queue levels equal to the reference, responses only to a burst at
the head, retirement only of a job end at the head and never a job end held
there, ``bready`` with a burst at the head, ``retire_valid`` one cycle after
``retire_now``, the retirement fields against the reference, and quiet
outputs in reset.

The module has no testbench of its own. It runs in the unit tests of both
output units (``ccl-out-*`` and ``hdr-out-*``) and in the CCL top-level
tests, which bind its checker. When csw_ccl_out moved to it, the new
csw_ccl_out was proved equal to the old one (see the csw_ccl_out notes).
