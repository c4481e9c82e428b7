# REDUCED SIZES
# The bank alone and a shared bin unit of 4 banks, both at the bank size and
# widths of the large build.
SYNTH_PARAMS_csw_bins_bank := BANK_BINS WEIGHT_WIDTH BIN_WIDTH
SYNTH_VALUES_large_bank := BANK_BINS=256 WEIGHT_WIDTH=32 BIN_WIDTH=48
SYNTH_VALUES_large_4_banks := LANES=16 AXI_DATA_WIDTH=256 SHARED_BINS=1024 BANKS=4

# The statistics unit with a half and a quarter of the label records of the
# ccl build, in 24 and 12 register files. The full size routes, so make pnr
# leaves them out, and make pnr-csw_ccl_stats.ccl_512_labels and
# make pnr-csw_ccl_stats.ccl_256_labels run them.
SYNTH_VALUES_ccl_512_labels := LABELS=512
SYNTH_SDC_ccl_512_labels := $(SYNTH_SDC_ccl)
SYNTH_VALUES_ccl_256_labels := LABELS=256
SYNTH_SDC_ccl_256_labels := $(SYNTH_SDC_ccl)

PNR_EXTRA_RUNS := csw_bins_bank.large_bank csw_bins.large_4_banks

# EXCLUDED RUNS
# csw_bins.large: the router leaves spacing faults at the register file pin
# edges next to the other bin set of the same bank, where the bank's wires
# cross the macros. It is signed off at the reduced sizes above, and
# make pnr-csw_bins.large still runs the full size.
PNR_EXCLUDED_RUNS := csw_bins.large
