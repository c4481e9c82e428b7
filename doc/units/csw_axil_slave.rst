csw_axil_slave design notes
===========================

csw_axil_slave is the AXI4-Lite channel logic that the three register units
share (csw_regs in Coswig-HIST, csw_ccl_regs in Coswig-CCL and csw_hdr_regs
in Coswig-HDR). It holds the
address and data of one write and one read and hands them to the unit as a
one-cycle write strobe and a read address. The unit decodes both and
returns whether the address is mapped and, for a read, the word. The
register map stays in the unit.

Ports
-----

=================  ====  ===============  ==================================================
Port               Dir   Width            Use
=================  ====  ===============  ==================================================
``s_axil_*``       --    ``DATA_WIDTH``   register slave, ``ADDR_WIDTH``-bit byte addresses
``write_fire``     out   1                the held write takes effect at the coming edge
``write_addr``     out   word address     held write word address
``write_data``     out   ``DATA_WIDTH``   held write data
``write_strb``     out   bytes            held write strobes
``write_mapped``   in    1                ``write_addr`` is a register, so BRESP is OKAY
``read_addr``      out   word address     held read word address
``read_data``      in    ``DATA_WIDTH``   the word at ``read_addr``
``read_mapped``    in    1                ``read_addr`` is a register, so RRESP is OKAY
=================  ====  ===============  ==================================================

Both units use ``ADDR_WIDTH`` 12 and ``DATA_WIDTH`` 32, so the word
address is 10 bits and there are four strobes.

Operation
---------

AW and W each have a holding register, so either may arrive first. A write
takes effect at the edge after both are held and no write response waits
(``write_fire``), and ``bvalid`` rises at that same edge with OKAY or
SLVERR from ``write_mapped``. AW and W of the next write are accepted while
a response waits, but the write itself waits until the response is taken.

A read is held for one cycle after AR is accepted. At the end of that cycle
``read_data`` and ``read_mapped`` are registered into RDATA and RRESP and
``rvalid`` rises, so a read returns the state after the edge that accepted
AR. ``arready`` is low while a read is held or its response waits.

* Only the word address is passed on, so the two byte offset bits and
  ``awprot`` and ``arprot`` are ignored.
* Every ready and valid output is gated with ``rst_n``, so nothing is
  accepted or offered in a cycle in which ``rst_n`` is low. The holding
  flags are cleared by the first edge that samples ``rst_n`` low, so an
  access offered in the first cycle after reset is accepted at once.
* The held address, data and responses are not reset. They are read only
  behind the flags, which are.

Verification
------------

``csw_axil_slave_checker`` (``dv/checkers``) is bound to every instance. It
asserts the following:

* readies and response valids are low in reset
* at most one write address and one write data are held and not yet
  performed, so the next write can wait behind a response but a third
  cannot be accepted
* at most one read is accepted and not yet answered
* a write strobe comes only with both halves held and no response waiting
* ``bvalid`` rises one edge after the write and only for a performed write,
  and ``rvalid`` rises two edges after AR
* responses are held until taken, with codes that follow ``write_mapped``
  and ``read_mapped``

The unit testbench ``dv/units/regs_common`` (``regs-common-slave``) puts
four byte-writable words behind the slave and drives it with the register
unit driver of ``dv/common/csw_register_pkg.sv``: every strobe pattern on
every word, random reads and writes to mapped and unmapped byte addresses,
a write and a read in flight together, and back-to-back requests with no
delays in each AW and W order. ``regs-common-overlap`` offers each write
as soon as the one before is accepted, with ``bready`` held low for 4 to 12
cycles, and checks the four words against the bus alone: a write takes
effect when its ``bvalid`` rises, and a read accepted while the next write
is held returns the earlier value. The three register unit testbenches test
the slave again inside their units, including reset in mid transfer, an
access in the first cycle after reset and the same overlapped writes.

No test offers a read address while a read response waits, because the
register drivers start a read only after the last one has returned. The
rule that such a read waits is held by the checker alone.
