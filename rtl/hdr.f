+incdir+rtl/include
rtl/common/csw_fifo.v
rtl/common/csw_skid.v
rtl/common/csw_ram_1r1w.v
rtl/common/csw_axil_slave.v
rtl/common/csw_byte_merge.v
rtl/common/csw_desc_queue.v
rtl/common/csw_done_queue.v
rtl/common/csw_write_retire.v
rtl/csw_hdr_regs_queue.v
rtl/csw_hdr_regs_sets.v
rtl/csw_hdr_regs.v
rtl/csw_hdr_fetch_shape.v
rtl/csw_hdr_fetch_issue.v
rtl/csw_hdr_fetch_ring.v
rtl/csw_hdr_fetch_group.v
rtl/csw_hdr_fetch.v
rtl/csw_hdr_multiply.v
rtl/csw_hdr_round.v
rtl/csw_hdr_set_select.v
rtl/csw_hdr_merge_pair.v
rtl/csw_hdr_merge_lane.v
rtl/csw_hdr_merge.v
rtl/csw_hdr_tnr_window.v
rtl/csw_hdr_tnr_blend.v
rtl/csw_hdr_tnr.v
rtl/csw_hdr_out.v
rtl/csw_hdr.v
