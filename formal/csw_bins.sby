[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 28
multiclock off
timeout 600

[engines]
prove: smtbmc bitwuzla
reach: smtbmc yices

[script]
read_slang -D FORMAL -I include csw_ram_1r1w.v csw_bins_bank.v csw_bins.v csw_bins_formal.sv --top csw_bins_formal
prep -top csw_bins_formal
memory_map
opt -fast

[files]
include/csw_defs.vh rtl/include/csw_defs.vh
rtl/common/csw_ram_1r1w.v
rtl/csw_bins_bank.v
rtl/csw_bins.v
formal/csw_bins_formal.sv
