[tasks]
order
account
prove

[options]
order: mode bmc
order: depth 12
account: mode bmc
account: depth 8
prove: mode prove
multiclock off
timeout 300

[engines]
order: abc bmc3
account: abc bmc3
prove: abc pdr

[script]
order: read_slang -D FORMAL -I include csw_skid.v csw_conflict_tree.v csw_conflict_queue.v csw_conflict.v csw_conflict_formal.sv --top csw_conflict_formal -G CHECK_ACCOUNT=0
account: read_slang -D FORMAL -I include csw_skid.v csw_conflict_tree.v csw_conflict_queue.v csw_conflict.v csw_conflict_formal.sv --top csw_conflict_formal -G CHECK_ORDER=0 -G SMALL_WEIGHTS=1 -G ACCOUNT_WIDTH=4
prove: read_slang -D FORMAL -I include csw_skid.v csw_conflict_tree.v csw_conflict_queue.v csw_conflict.v csw_conflict_formal.sv --top csw_conflict_formal -G SMALL_WEIGHTS=1 -G ACCOUNT_WIDTH=4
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
