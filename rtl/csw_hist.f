+incdir+rtl/include
rtl/common/csw_fifo.v
rtl/common/csw_skid.v
rtl/common/csw_ram_1r1w.v
rtl/common/csw_axil_slave.v
rtl/common/csw_byte_merge.v
rtl/common/csw_desc_queue.v
rtl/common/csw_done_queue.v
rtl/csw_regs.v
rtl/csw_regs_check.v
rtl/csw_regs_queue.v
rtl/csw_fetch.v
rtl/csw_fetch_align.v
rtl/csw_index_setup.v
rtl/csw_index.v
rtl/csw_private.v
rtl/csw_private_lane.v
rtl/csw_private_tree.v
rtl/csw_conflict.v
rtl/csw_conflict_queue.v
rtl/csw_conflict_tree.v
rtl/csw_bins_bank.v
rtl/csw_bins.v
rtl/csw_twiddle_rom.v
rtl/csw_out_csa.v
rtl/csw_out_combine.v
rtl/csw_out_write.v
rtl/csw_out.v
rtl/csw_hist.v
