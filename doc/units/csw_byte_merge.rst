csw_byte_merge design notes
===========================

csw_byte_merge writes the bytes of a register word whose strobe is set and
keeps the others. It is combinational, with one 2-to-1 multiplexer a byte.
Each register unit has one merge a module: the module first selects the
addressed register's current word by ``write_addr``, the merge combines it
with ``write_data`` under ``write_strb``, and each register takes its
fields from the merged word when its address is written. A register that
ignores the strobes, such as ``IRQ_ENABLE`` in csw_ccl_regs, does not use
it.

=================  ====  ================  ==========================================
Port               Dir   Width             Use
=================  ====  ================  ==========================================
``old_word``       in    ``DATA_WIDTH``    current word
``new_word``       in    ``DATA_WIDTH``    write data
``strobe``         in    ``DATA_WIDTH/8``  byte strobes
``merged_word``    out   ``DATA_WIDTH``    ``new_word`` where the strobe is set, else
                                           ``old_word``
=================  ====  ================  ==========================================

The merge has no state, so it has no checker. ``regs-common-slave`` writes
every strobe pattern to every word behind it, and the register unit tests
write random strobes to every read-write register.
