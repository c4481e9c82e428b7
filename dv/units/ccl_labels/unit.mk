CCL_LABELS_FILES := +incdir+rtl/include rtl/common/csw_fifo.v rtl/common/csw_ram_1r1w.v \
  rtl/csw_ccl_labels_pool.v rtl/csw_ccl_labels.v dv/macros/fakeregfile_128x64.v \
  dv/ccl/checkers/csw_ccl_labels_checker.sv dv/ccl/checkers/csw_ccl_labels_bind.sv \
  dv/checkers/csw_fifo_checker.sv dv/checkers/csw_fifo_bind.sv dv/units/ccl_labels/tb_ccl_labels.sv
# Random rows are fewer at full size, where a row runs for up to 3,072 cycles.
CCL_LABELS_SIZE_8 := -GLABELS=8 -GMAX_WIDTH=16 -GROWS=400
CCL_LABELS_SIZE_16 := -GLABELS=16 -GMAX_WIDTH=32 -GROWS=400
CCL_LABELS_SIZE_full := -GLABELS=1024 -GMAX_WIDTH=4096 -GROWS=30
CCL_LABELS_MODE_basic := -GMODE=0
CCL_LABELS_MODE_replay := -GMODE=1
CCL_LABELS_MODE_free := -GMODE=2
CCL_LABELS_MODE_exhaust := -GMODE=3
CCL_LABELS_MODE_random := -GMODE=4
CCL_LABELS_MODE_reset := -GMODE=5
CCL_LABELS_MODE_discard := -GMODE=6
CCL_LABELS_SEED_basic-16 := 41
CCL_LABELS_SEED_basic-full := 42
CCL_LABELS_SEED_replay-16 := 43
CCL_LABELS_SEED_replay-full := 44
CCL_LABELS_SEED_free-8 := 45
CCL_LABELS_SEED_free-16 := 46
CCL_LABELS_SEED_exhaust-8 := 47
CCL_LABELS_SEED_exhaust-16 := 48
CCL_LABELS_SEED_random-8 := 49
CCL_LABELS_SEED_random-16 := 50
CCL_LABELS_SEED_random-full := 51
CCL_LABELS_SEED_reset-8 := 52
CCL_LABELS_SEED_reset-16 := 53
CCL_LABELS_SEED_discard-8 := 54
CCL_LABELS_SEED_discard-16 := 55

CCL_LABELS_TESTS := $(addprefix ccl-labels-,basic-16 basic-full replay-16 replay-full free-8 free-16 \
  exhaust-8 exhaust-16 random-8 random-16 random-full reset-8 reset-16 discard-8 discard-16)
TESTS += $(CCL_LABELS_TESTS)

$(addprefix test-,$(CCL_LABELS_TESTS)): test-ccl-labels-%:
	@dv/scripts/run_sim.sh ccl-labels-$* $(LOG_DIR) $(CCL_LABELS_SEED_$*) tb $(CCL_LABELS_FILES) \
	  $(CCL_LABELS_SIZE_$(lastword $(subst -, ,$*))) $(CCL_LABELS_MODE_$(firstword $(subst -, ,$*))) \
	  $(call sim_random_init,$(CCL_LABELS_SEED_$*),csw_ccl_labels)
