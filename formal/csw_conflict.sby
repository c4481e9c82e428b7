[tasks]
order
skid
b
c
side
ledger
queues
account
total

[options]
order: mode prove
order: depth 2
skid: mode prove
skid: depth 2
b: mode prove
b: depth 2
c: mode prove
c: depth 2
side: mode prove
side: depth 2
ledger: mode prove
ledger: depth 2
queues: mode prove
queues: depth 2
account: mode bmc
account: depth 8
total: mode prove
total: depth 2
multiclock off
timeout 600

[engines]
order: smtbmc bitwuzla
skid: smtbmc bitwuzla
b: smtbmc bitwuzla
c: smtbmc bitwuzla
side: smtbmc bitwuzla
ledger: smtbmc bitwuzla
queues: smtbmc bitwuzla
account: abc bmc3
total: smtbmc bitwuzla

[script]
order: read_slang -D FORMAL -I include csw_skid.v csw_conflict_tree.v csw_conflict_queue.v csw_conflict.v csw_conflict_formal.sv --top csw_conflict_formal -G CHECK_ACCOUNT=0 -G PRIV_WIDTH=2
skid: read_slang -D FORMAL -I include csw_skid.v csw_conflict_tree.v csw_conflict_queue.v csw_conflict.v csw_conflict_formal.sv --top csw_conflict_formal -G CHECK_ACCOUNT=1 -G PRIV_WIDTH=2 -G ACCOUNT_WIDTH=4
b: read_slang -D FORMAL -I include csw_skid.v csw_conflict_tree.v csw_conflict_queue.v csw_conflict.v csw_conflict_formal.sv --top csw_conflict_formal -G CHECK_ACCOUNT=2 -G PRIV_WIDTH=2 -G ACCOUNT_WIDTH=4
c: read_slang -D FORMAL -I include csw_skid.v csw_conflict_tree.v csw_conflict_queue.v csw_conflict.v csw_conflict_formal.sv --top csw_conflict_formal -G CHECK_ACCOUNT=4 -G PRIV_WIDTH=2 -G ACCOUNT_WIDTH=4
side: read_slang -D FORMAL -I include csw_skid.v csw_conflict_tree.v csw_conflict_queue.v csw_conflict.v csw_conflict_formal.sv --top csw_conflict_formal -G CHECK_ACCOUNT=8 -G PRIV_WIDTH=2 -G ACCOUNT_WIDTH=4
ledger: read_slang -D FORMAL -I include csw_skid.v csw_conflict_tree.v csw_conflict_queue.v csw_conflict.v csw_conflict_formal.sv --top csw_conflict_formal -G CHECK_ACCOUNT=16 -G PRIV_WIDTH=2 -G ACCOUNT_WIDTH=4
queues: read_slang -D FORMAL -I include csw_skid.v csw_conflict_tree.v csw_conflict_queue.v csw_conflict.v csw_conflict_formal.sv --top csw_conflict_formal -G CHECK_ACCOUNT=32 -G PRIV_WIDTH=2 -G ACCOUNT_WIDTH=4
account: read_slang -D FORMAL -I include csw_skid.v csw_conflict_tree.v csw_conflict_queue.v csw_conflict.v csw_conflict_formal.sv --top csw_conflict_formal -G CHECK_ORDER=0 -G PRIV_WIDTH=2 -G ACCOUNT_WIDTH=4
total: read_slang -D FORMAL -I include csw_skid.v csw_conflict_tree.v csw_conflict_queue.v csw_conflict.v csw_conflict_formal.sv --top csw_conflict_formal -G PRIV_WIDTH=2 -G ACCOUNT_WIDTH=2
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
