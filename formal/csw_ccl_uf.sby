[tasks]
sums
ledger
progress
reach
deep
reachdeep

[options]
sums: mode bmc
sums: depth 42
ledger: mode bmc
ledger: depth 38
progress: mode bmc
progress: depth 40
reach: mode cover
reach: depth 42
reach: skip 36
deep: mode bmc
deep: depth 60
reachdeep: mode cover
reachdeep: depth 60
reachdeep: skip 50
multiclock off
timeout 600

[engines]
sums: smtbmc bitwuzla
ledger: smtbmc bitwuzla
progress: smtbmc bitwuzla
reach: smtbmc yices
deep: smtbmc bitwuzla
reachdeep: smtbmc yices

[script]
sums: read_slang -D FORMAL -I include -G CHECK_LEDGER=0 csw_fifo.v csw_ram_1r1w.v csw_ram_1rw.v csw_ccl_walk_queue.v csw_ccl_walk_stack.v csw_ccl_walk_look.v csw_ccl_walk.v csw_ccl_labels_pool.v csw_ccl_labels.v csw_ccl_stats_terms.v csw_ccl_stats.v csw_formal_hold.sv csw_ccl_uf_formal.sv --top csw_ccl_uf_formal
ledger: read_slang -D FORMAL -I include -G CHECK_SUMS=0 csw_fifo.v csw_ram_1r1w.v csw_ram_1rw.v csw_ccl_walk_queue.v csw_ccl_walk_stack.v csw_ccl_walk_look.v csw_ccl_walk.v csw_ccl_labels_pool.v csw_ccl_labels.v csw_ccl_stats_terms.v csw_ccl_stats.v csw_formal_hold.sv csw_ccl_uf_formal.sv --top csw_ccl_uf_formal
progress: read_slang -D FORMAL -I include -G PROGRESS=1 -G CHECK_LEDGER=0 csw_fifo.v csw_ram_1r1w.v csw_ram_1rw.v csw_ccl_walk_queue.v csw_ccl_walk_stack.v csw_ccl_walk_look.v csw_ccl_walk.v csw_ccl_labels_pool.v csw_ccl_labels.v csw_ccl_stats_terms.v csw_ccl_stats.v csw_formal_hold.sv csw_ccl_uf_formal.sv --top csw_ccl_uf_formal
reach: read_slang -D FORMAL -I include -G PROGRESS=1 -G CHECK_SUMS=0 -G CHECK_LEDGER=0 csw_fifo.v csw_ram_1r1w.v csw_ram_1rw.v csw_ccl_walk_queue.v csw_ccl_walk_stack.v csw_ccl_walk_look.v csw_ccl_walk.v csw_ccl_labels_pool.v csw_ccl_labels.v csw_ccl_stats_terms.v csw_ccl_stats.v csw_formal_hold.sv csw_ccl_uf_formal.sv --top csw_ccl_uf_formal
deep: read_slang -D FORMAL -I include csw_fifo.v csw_ram_1r1w.v csw_ram_1rw.v csw_ccl_walk_queue.v csw_ccl_walk_stack.v csw_ccl_walk_look.v csw_ccl_walk.v csw_ccl_labels_pool.v csw_ccl_labels.v csw_ccl_stats_terms.v csw_ccl_stats.v csw_formal_hold.sv csw_ccl_uf_formal.sv --top csw_ccl_uf_formal
reachdeep: read_slang -D FORMAL -D CSW_CCL_UF_DEEP -I include -G PROGRESS=1 -G CHECK_SUMS=0 -G CHECK_LEDGER=0 csw_fifo.v csw_ram_1r1w.v csw_ram_1rw.v csw_ccl_walk_queue.v csw_ccl_walk_stack.v csw_ccl_walk_look.v csw_ccl_walk.v csw_ccl_labels_pool.v csw_ccl_labels.v csw_ccl_stats_terms.v csw_ccl_stats.v csw_formal_hold.sv csw_ccl_uf_formal.sv --top csw_ccl_uf_formal
prep -top csw_ccl_uf_formal
memory_map
opt -fast

[files]
include/csw_ccl_defs.vh rtl/include/csw_ccl_defs.vh
rtl/common/csw_fifo.v
rtl/common/csw_ram_1r1w.v
rtl/common/csw_ram_1rw.v
rtl/csw_ccl_walk_queue.v
rtl/csw_ccl_walk_stack.v
rtl/csw_ccl_walk_look.v
rtl/csw_ccl_walk.v
rtl/csw_ccl_labels_pool.v
rtl/csw_ccl_labels.v
rtl/csw_ccl_stats_terms.v
rtl/csw_ccl_stats.v
formal/csw_formal_hold.sv
formal/csw_ccl_uf_formal.sv
