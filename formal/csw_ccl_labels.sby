[tasks]
logs
pool
replay
roots
own
parents
reach

[options]
logs: mode prove
logs: depth 2
pool: mode prove
pool: depth 2
replay: mode prove
replay: depth 2
roots: mode prove
roots: depth 2
own: mode prove
own: depth 2
parents: mode prove
parents: depth 2
reach: mode cover
reach: depth 24
multiclock off
timeout 600

[engines]
logs: smtbmc bitwuzla
pool: smtbmc bitwuzla
replay: smtbmc bitwuzla
roots: smtbmc bitwuzla
own: smtbmc bitwuzla
parents: smtbmc bitwuzla
reach: smtbmc yices

[script]
logs: read_slang -D FORMAL csw_fifo.v csw_ram_1r1w.v csw_ccl_labels_pool.v csw_ccl_labels.v csw_ccl_labels_formal.sv --top csw_ccl_labels_formal -G CHECK=1
pool: read_slang -D FORMAL csw_fifo.v csw_ram_1r1w.v csw_ccl_labels_pool.v csw_ccl_labels.v csw_ccl_labels_formal.sv --top csw_ccl_labels_formal -G CHECK=2 -G ASSUME=1
replay: read_slang -D FORMAL csw_fifo.v csw_ram_1r1w.v csw_ccl_labels_pool.v csw_ccl_labels.v csw_ccl_labels_formal.sv --top csw_ccl_labels_formal -G CHECK=4 -G ASSUME=1
roots: read_slang -D FORMAL csw_fifo.v csw_ram_1r1w.v csw_ccl_labels_pool.v csw_ccl_labels.v csw_ccl_labels_formal.sv --top csw_ccl_labels_formal -G CHECK=8 -G ASSUME=7
own: read_slang -D FORMAL csw_fifo.v csw_ram_1r1w.v csw_ccl_labels_pool.v csw_ccl_labels.v csw_ccl_labels_formal.sv --top csw_ccl_labels_formal -G CHECK=16 -G ASSUME=15
parents: read_slang -D FORMAL csw_fifo.v csw_ram_1r1w.v csw_ccl_labels_pool.v csw_ccl_labels.v csw_ccl_labels_formal.sv --top csw_ccl_labels_formal -G CHECK=32 -G ASSUME=31
reach: read_slang -D FORMAL csw_fifo.v csw_ram_1r1w.v csw_ccl_labels_pool.v csw_ccl_labels.v csw_ccl_labels_formal.sv --top csw_ccl_labels_formal -G CHECK=0
prep -top csw_ccl_labels_formal
memory_map
opt -fast
opt_clean

[files]
rtl/common/csw_fifo.v
rtl/common/csw_ram_1r1w.v
rtl/csw_ccl_labels_pool.v
rtl/csw_ccl_labels.v
formal/csw_ccl_labels_formal.sv
