[tasks]
cached
data
reach

[options]
cached: mode prove
data: mode prove
reach: mode cover
reach: depth 24
multiclock off
timeout 600

[engines]
cached: abc pdr
data: abc pdr
reach: smtbmc yices

[script]
cached: read_slang -D FORMAL -D CHECK_CACHED csw_ram_1r1w.v csw_ccl_walk_stack.v csw_ccl_walk_stack_formal.sv --top csw_ccl_walk_stack_formal
data: read_slang -D FORMAL -D CHECK_DATA csw_ram_1r1w.v csw_ccl_walk_stack.v csw_ccl_walk_stack_formal.sv --top csw_ccl_walk_stack_formal
reach: read_slang -D FORMAL -D CHECK_REACH csw_ram_1r1w.v csw_ccl_walk_stack.v csw_ccl_walk_stack_formal.sv --top csw_ccl_walk_stack_formal
prep -top csw_ccl_walk_stack_formal
memory_map
opt -fast

[files]
rtl/common/csw_ram_1r1w.v
rtl/csw_ccl_walk_stack.v
formal/csw_ccl_walk_stack_formal.sv
