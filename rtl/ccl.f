+incdir+rtl/include
rtl/common/csw_fifo.v
rtl/common/csw_skid.v
rtl/common/csw_ram_1r1w.v
rtl/common/csw_ram_1rw.v
rtl/common/csw_axil_slave.v
rtl/common/csw_byte_merge.v
rtl/common/csw_desc_queue.v
rtl/common/csw_done_queue.v
rtl/common/csw_write_retire.v
rtl/csw_fetch.v
rtl/csw_fetch_align.v
rtl/csw_ccl_regs_queue.v
rtl/csw_ccl_regs.v
rtl/csw_ccl_runs_scan.v
rtl/csw_ccl_runs_sums.v
rtl/csw_ccl_runs.v
rtl/csw_ccl_walk_queue.v
rtl/csw_ccl_walk_look.v
rtl/csw_ccl_walk_stack.v
rtl/csw_ccl_walk.v
rtl/csw_ccl_labels_pool.v
rtl/csw_ccl_labels.v
rtl/csw_ccl_stats_terms.v
rtl/csw_ccl_stats.v
rtl/csw_ccl_out.v
rtl/csw_ccl.v
