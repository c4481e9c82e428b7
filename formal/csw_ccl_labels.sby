[tasks]
logs
pool
parents
parentsy
all
bmc
reach

[options]
logs: mode prove
logs: depth 2
pool: mode prove
pool: depth 2
parents: mode prove
parents: depth 2
parentsy: mode prove
parentsy: depth 2
all: mode prove
all: depth 2
bmc: mode bmc
bmc: depth 30
reach: mode cover
reach: depth 30
multiclock off
timeout 600

[engines]
parentsy: smtbmc yices
logs: smtbmc bitwuzla
pool: smtbmc bitwuzla
parents: smtbmc bitwuzla
all: smtbmc bitwuzla
bmc: smtbmc bitwuzla
reach: smtbmc yices

[script]
logs: read_slang -D FORMAL csw_fifo.v csw_ram_1r1w.v csw_ccl_labels_pool.v csw_ccl_labels.v csw_ccl_labels_formal.sv --top csw_ccl_labels_formal -G CHECK=1
pool: read_slang -D FORMAL csw_fifo.v csw_ram_1r1w.v csw_ccl_labels_pool.v csw_ccl_labels.v csw_ccl_labels_formal.sv --top csw_ccl_labels_formal -G CHECK=2 -G ASSUME=1
parents: read_slang -D FORMAL csw_fifo.v csw_ram_1r1w.v csw_ccl_labels_pool.v csw_ccl_labels.v csw_ccl_labels_formal.sv --top csw_ccl_labels_formal -G CHECK=4 -G ASSUME=3
parentsy: read_slang -D FORMAL csw_fifo.v csw_ram_1r1w.v csw_ccl_labels_pool.v csw_ccl_labels.v csw_ccl_labels_formal.sv --top csw_ccl_labels_formal -G CHECK=4 -G ASSUME=3
all: read_slang -D FORMAL csw_fifo.v csw_ram_1r1w.v csw_ccl_labels_pool.v csw_ccl_labels.v csw_ccl_labels_formal.sv --top csw_ccl_labels_formal
bmc: read_slang -D FORMAL csw_fifo.v csw_ram_1r1w.v csw_ccl_labels_pool.v csw_ccl_labels.v csw_ccl_labels_formal.sv --top csw_ccl_labels_formal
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
