HDR_MERGE_FILES := +incdir+rtl/include rtl/common/csw_skid.v \
  rtl/csw_hdr_multiply.v rtl/csw_hdr_round.v rtl/csw_hdr_set_select.v rtl/csw_hdr_merge_pair.v \
  rtl/csw_hdr_merge_lane.v rtl/csw_hdr_merge.v \
  dv/hdr/checkers/csw_hdr_merge_checker.sv dv/hdr/checkers/csw_hdr_merge_bind.sv \
  dv/checkers/csw_skid_checker.sv dv/checkers/csw_skid_bind.sv \
  dv/units/hdr_merge/tb_hdr_merge.sv
HDR_MERGE_MODE_random := -GMODE=0 -GJOBS=400
HDR_MERGE_MODE_rate := -GMODE=1 -GJOBS=200
HDR_MERGE_MODE_backpressure := -GMODE=2 -GJOBS=300
HDR_MERGE_MODE_reset := -GMODE=3 -GJOBS=240
HDR_MERGE_SEED_random := 61
HDR_MERGE_SEED_rate := 62
HDR_MERGE_SEED_backpressure := 63
HDR_MERGE_SEED_reset := 64

HDR_MERGE_TESTS := $(addprefix hdr-merge-,random rate backpressure reset)
TESTS += $(HDR_MERGE_TESTS)

# Every state bit of the unit starts at a random value, so no test relies on
# an initial value that reset does not set.
$(addprefix test-,$(HDR_MERGE_TESTS)): test-hdr-merge-%:
	@dv/scripts/run_sim.sh hdr-merge-$* $(LOG_DIR) $(HDR_MERGE_SEED_$*) tb $(HDR_MERGE_FILES) \
	  $(HDR_MERGE_MODE_$*) $(call sim_random_init,$(HDR_MERGE_SEED_$*),csw_hdr_merge)

# The carry-save multiplier alone, in the three shapes the merge builds, against
# the plain product
HDR_MERGE_MULTIPLY_FILES := rtl/csw_hdr_multiply.v dv/units/hdr_merge/tb_hdr_merge_multiply.sv
TESTS += hdr-merge-multiply

test-hdr-merge-multiply:
	@dv/scripts/run_sim.sh hdr-merge-multiply $(LOG_DIR) 65 tb $(HDR_MERGE_MULTIPLY_FILES)
