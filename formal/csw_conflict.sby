[tasks]
order
stages
account
queues

[options]
order: mode prove
order: depth 2
stages: mode prove
stages: depth 2
account: mode bmc
account: depth 8
queues: mode prove
queues: depth 2
multiclock off
timeout 300

[engines]
order: smtbmc yices
stages: smtbmc yices
account: abc bmc3
queues: smtbmc yices

[script]
order: read_slang -D FORMAL -I include csw_skid.v csw_conflict_tree.v csw_conflict_queue.v csw_conflict.v csw_conflict_formal.sv --top csw_conflict_formal -G CHECK_ACCOUNT=0
stages: read_slang -D FORMAL -I include csw_skid.v csw_conflict_tree.v csw_conflict_queue.v csw_conflict.v csw_conflict_formal.sv --top csw_conflict_formal -G CHECK_ACCOUNT=1 -G SMALL_WEIGHTS=1 -G ACCOUNT_WIDTH=4
account: read_slang -D FORMAL -I include csw_skid.v csw_conflict_tree.v csw_conflict_queue.v csw_conflict.v csw_conflict_formal.sv --top csw_conflict_formal -G CHECK_ORDER=0 -G SMALL_WEIGHTS=1 -G ACCOUNT_WIDTH=4
queues: read_slang -D FORMAL -I include csw_skid.v csw_conflict_tree.v csw_conflict_queue.v csw_conflict.v csw_conflict_formal.sv --top csw_conflict_formal -G CHECK_ACCOUNT=2 -G SMALL_WEIGHTS=1 -G ACCOUNT_WIDTH=4
prep -top csw_conflict_formal
memory_map
opt -fast

[files]
include/csw_defs.vh rtl/include/csw_defs.vh
rtl/common/csw_skid.v
rtl/csw_conflict_tree.v
rtl/csw_conflict_queue.v
rtl/csw_conflict.v
formal/csw_conflict_formal.sv
