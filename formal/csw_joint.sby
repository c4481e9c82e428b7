[tasks]
sums
deep
reach

[options]
sums: mode bmc
sums: depth 25
deep: mode bmc
deep: depth 29
reach: mode cover
reach: depth 30
multiclock off
timeout 600

[engines]
sums: smtbmc bitwuzla
deep: smtbmc bitwuzla
reach: smtbmc yices

[script]
read_slang -D FORMAL -I include csw_fifo.v csw_ram_1r1w.v csw_skid.v csw_private_tree.v csw_private_lane.v csw_private.v csw_conflict_tree.v csw_conflict_queue.v csw_conflict.v csw_bins_bank.v csw_bins.v csw_formal_hold.sv csw_joint_formal.sv --top csw_joint_formal
prep -top csw_joint_formal
memory_map
opt -fast

[files]
include/csw_defs.vh rtl/include/csw_defs.vh
rtl/common/csw_fifo.v
rtl/common/csw_ram_1r1w.v
rtl/common/csw_skid.v
rtl/csw_private_tree.v
rtl/csw_private_lane.v
rtl/csw_private.v
rtl/csw_conflict_tree.v
rtl/csw_conflict_queue.v
rtl/csw_conflict.v
rtl/csw_bins_bank.v
rtl/csw_bins.v
formal/csw_formal_hold.sv
formal/csw_joint_formal.sv
