[tasks]
walk
issue
groups
strict
reach

[options]
walk: mode bmc
walk: depth 16
issue: mode bmc
issue: depth 16
groups: mode bmc
groups: depth 16
strict: mode bmc
strict: depth 16
reach: mode cover
reach: depth 22
multiclock off
timeout 600

[engines]
walk: smtbmc bitwuzla
issue: smtbmc bitwuzla
groups: smtbmc bitwuzla
strict: smtbmc bitwuzla
reach: smtbmc yices

[script]
walk: read_slang -D FORMAL -I include csw_fifo.v csw_fetch_align.v csw_fetch.v csw_fetch_formal.sv --top csw_fetch_formal -G CHECK=1
issue: read_slang -D FORMAL -I include csw_fifo.v csw_fetch_align.v csw_fetch.v csw_fetch_formal.sv --top csw_fetch_formal -G CHECK=2
groups: read_slang -D FORMAL -I include csw_fifo.v csw_fetch_align.v csw_fetch.v csw_fetch_formal.sv --top csw_fetch_formal -G CHECK=4
strict: read_slang -D FORMAL -I include csw_fifo.v csw_fetch_align.v csw_fetch.v csw_fetch_formal.sv --top csw_fetch_formal -G CHECK=0 -G CHECK_STRICT=1
reach: read_slang -D FORMAL -I include csw_fifo.v csw_fetch_align.v csw_fetch.v csw_fetch_formal.sv --top csw_fetch_formal
prep -top csw_fetch_formal
memory_map
opt -fast
opt_clean

[files]
include/csw_defs.vh rtl/include/csw_defs.vh
rtl/common/csw_fifo.v
rtl/csw_fetch_align.v
rtl/csw_fetch.v
formal/csw_fetch_formal.sv
