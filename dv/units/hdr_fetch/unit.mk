# Fetch unit of Coswig-HDR against a behavioural read slave and its own expected groups.
# The unit list can be overridden to run the testbench on another copy of the unit.
HDR_FETCH_RTL ?= $(sort $(wildcard rtl/csw_hdr_fetch_*.v)) rtl/csw_hdr_fetch.v
HDR_FETCH_FILES = +incdir+rtl/include \
  rtl/common/csw_fifo.v rtl/common/csw_ram_1r1w.v dv/macros/fakeregfile_128x64.v \
  $(HDR_FETCH_RTL) \
  dv/hdr/checkers/csw_hdr_fetch_checker.sv dv/hdr/checkers/csw_hdr_fetch_bind.sv \
  dv/checkers/csw_fifo_checker.sv dv/checkers/csw_fifo_bind.sv \
  dv/units/hdr_fetch/tb_hdr_fetch.sv

# Test number, seed and job count
HDR_FETCH_mix := -GTEST=0 301 -GJOBS=40
HDR_FETCH_widths := -GTEST=1 302
HDR_FETCH_switch := -GTEST=2 303 -GJOBS=24
HDR_FETCH_bad := -GTEST=3 304 -GJOBS=60
HDR_FETCH_error := -GTEST=4 305 -GJOBS=60
HDR_FETCH_reset := -GTEST=5 306 -GJOBS=60
HDR_FETCH_full := -GTEST=6 307
HDR_FETCH_rate := -GTEST=7 308
HDR_FETCH_rate-253 := -GTEST=7 309 -GREAD_LATENCY=253
HDR_FETCH_random := -GTEST=8 310 -GJOBS=120
HDR_FETCH_fast := -GTEST=9 311 -GJOBS=120
HDR_FETCH_rows := -GTEST=10 312
HDR_FETCH_follow := -GTEST=11 313 -GJOBS=20

HDR_FETCH_TESTS := $(addprefix hdr-fetch-,mix widths switch bad error reset full rate \
  rate-253 random fast rows follow)
TESTS += $(HDR_FETCH_TESTS)

# Every state bit of the unit starts at a random value.
hdr_fetch_seed = $(filter-out -G%,$(HDR_FETCH_$(1)))
hdr_fetch_random_init = $(foreach unit,csw_hdr_fetch csw_hdr_fetch_issue csw_hdr_fetch_ring csw_fifo \
  csw_hdr_fetch_group csw_ram_1r1w fakeregfile_128x64,$(call sim_random_init,$(1),$(unit)))

$(addprefix test-,$(HDR_FETCH_TESTS)): test-hdr-fetch-%:
	@dv/scripts/run_sim.sh hdr-fetch-$* $(LOG_DIR) $(call hdr_fetch_seed,$*) tb_hdr_fetch \
	  $(HDR_FETCH_FILES) $(filter -G%,$(HDR_FETCH_$*)) \
	  $(call hdr_fetch_random_init,$(call hdr_fetch_seed,$*))
