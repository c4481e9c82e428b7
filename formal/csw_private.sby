[tasks]
job
held

[options]
job: mode bmc
job: depth 14
held: mode bmc
held: depth 12
multiclock off
timeout 300

[engines]
job: abc bmc3
held: smtbmc yices

[script]
job: read_slang -D FORMAL -I include csw_fifo.v csw_ram_1r1w.v csw_private_tree.v csw_private_lane.v csw_private.v csw_private_formal.sv --top csw_private_formal
held: read_slang -D FORMAL -D CSW_FORMAL_HELD -I include csw_fifo.v csw_ram_1r1w.v csw_private_tree.v csw_private_lane.v csw_private.v csw_private_formal.sv --top csw_private_formal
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
formal/csw_private_formal.sv
