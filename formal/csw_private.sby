[tasks]
pipeline
lanes
stages
tree
fifo
ledger
ledgerwide
total
job
deep
reach

[options]
pipeline: mode prove
pipeline: depth 2
lanes: mode prove
lanes: depth 2
stages: mode prove
stages: depth 2
tree: mode prove
tree: depth 2
fifo: mode prove
fifo: depth 2
ledger: mode prove
ledger: depth 2
ledgerwide: mode prove
ledgerwide: depth 2
total: mode bmc
total: depth 10
job: mode bmc
job: depth 16
deep: mode bmc
deep: depth 18
reach: mode cover
reach: depth 20
multiclock off
timeout 600

[engines]
pipeline: smtbmc yices
lanes: smtbmc bitwuzla
stages: smtbmc bitwuzla
tree: smtbmc yices
fifo: smtbmc bitwuzla
ledger: smtbmc bitwuzla
ledgerwide: smtbmc bitwuzla
total: smtbmc yices
job: smtbmc bitwuzla
deep: smtbmc bitwuzla
reach: smtbmc yices

[script]
pipeline: read_slang -D FORMAL -I include csw_fifo.v csw_ram_1r1w.v csw_private_tree.v csw_private_lane.v csw_private.v csw_formal_hold.sv csw_private_formal.sv --top csw_private_formal -G CHECK=1
lanes: read_slang -D FORMAL -I include csw_fifo.v csw_ram_1r1w.v csw_private_tree.v csw_private_lane.v csw_private.v csw_formal_hold.sv csw_private_formal.sv --top csw_private_formal -G CHECK=10 -G ACCOUNT_CHECK=1
stages: read_slang -D FORMAL -I include csw_fifo.v csw_ram_1r1w.v csw_private_tree.v csw_private_lane.v csw_private.v csw_formal_hold.sv csw_private_formal.sv --top csw_private_formal -G CHECK=10 -G ACCOUNT_CHECK=66
tree: read_slang -D FORMAL -I include csw_fifo.v csw_ram_1r1w.v csw_private_tree.v csw_private_lane.v csw_private.v csw_formal_hold.sv csw_private_formal.sv --top csw_private_formal -G CHECK=10 -G ACCOUNT_CHECK=4
fifo: read_slang -D FORMAL -I include csw_fifo.v csw_ram_1r1w.v csw_private_tree.v csw_private_lane.v csw_private.v csw_formal_hold.sv csw_private_formal.sv --top csw_private_formal -G CHECK=10 -G ACCOUNT_CHECK=8
ledger: read_slang -D FORMAL -I include csw_fifo.v csw_ram_1r1w.v csw_private_tree.v csw_private_lane.v csw_private.v csw_formal_hold.sv csw_private_formal.sv --top csw_private_formal -G CHECK=10 -G ACCOUNT_CHECK=16 -G BALANCE_WIDTH=2
ledgerwide: read_slang -D FORMAL -I include csw_fifo.v csw_ram_1r1w.v csw_private_tree.v csw_private_lane.v csw_private.v csw_formal_hold.sv csw_private_formal.sv --top csw_private_formal -G CHECK=10 -G ACCOUNT_CHECK=144
total: read_slang -D FORMAL -I include csw_fifo.v csw_ram_1r1w.v csw_private_tree.v csw_private_lane.v csw_private.v csw_formal_hold.sv csw_private_formal.sv --top csw_private_formal -G CHECK=10 -G ACCOUNT_CHECK=48
job: read_slang -D FORMAL -I include csw_fifo.v csw_ram_1r1w.v csw_private_tree.v csw_private_lane.v csw_private.v csw_formal_hold.sv csw_private_formal.sv --top csw_private_formal -G CHECK=12
deep: read_slang -D FORMAL -I include csw_fifo.v csw_ram_1r1w.v csw_private_tree.v csw_private_lane.v csw_private.v csw_formal_hold.sv csw_private_formal.sv --top csw_private_formal -G CHECK=12
reach: read_slang -D FORMAL -I include csw_fifo.v csw_ram_1r1w.v csw_private_tree.v csw_private_lane.v csw_private.v csw_formal_hold.sv csw_private_formal.sv --top csw_private_formal -G CHECK=0
prep -top csw_private_formal
memory_map
opt -fast

[files]
include/csw_defs.vh rtl/include/csw_defs.vh
rtl/common/csw_fifo.v
rtl/common/csw_ram_1r1w.v
rtl/csw_private_tree.v
rtl/csw_private_lane.v
rtl/csw_private.v
formal/csw_formal_hold.sv
formal/csw_private_formal.sv
