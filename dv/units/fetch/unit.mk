FETCH_FILES := +incdir+rtl/include rtl/common/csw_fifo.v rtl/csw_fetch_align.v rtl/csw_fetch.v \
  dv/checkers/csw_fetch_checker.sv dv/checkers/csw_fetch_bind.sv dv/units/fetch/tb_fetch.sv \
  dv/checkers/csw_fifo_checker.sv dv/checkers/csw_fifo_bind.sv
FETCH_PARAMS_large := -GLANES=16 -GAXI_DATA_WIDTH=256
FETCH_PARAMS_small := -GLANES=4 -GAXI_DATA_WIDTH=64
FETCH_MODE_random := -GMODE=0 -GJOBS=220
FETCH_MODE_throughput := -GMODE=1
FETCH_MODE_error := -GMODE=2 -GJOBS=60
FETCH_MODE_held := -GMODE=3
FETCH_MODE_reset := -GMODE=4 -GJOBS=60
FETCH_MODE_wide := -GMODE=5
FETCH_SEED_random-large := 21
FETCH_SEED_random-small := 22
FETCH_SEED_throughput-large := 23
FETCH_SEED_throughput-small := 24
FETCH_SEED_error-large := 25
FETCH_SEED_error-small := 26
FETCH_SEED_held-large := 27
FETCH_SEED_held-small := 28
FETCH_SEED_reset-large := 29
FETCH_SEED_reset-small := 30
FETCH_SEED_wide-large := 31
FETCH_SEED_wide-small := 32

FETCH_TESTS := $(foreach mode,random error throughput held reset wide,$(foreach build,large small,fetch-$(mode)-$(build)))
TESTS += $(FETCH_TESTS)

$(addprefix test-,$(FETCH_TESTS)): test-fetch-%:
	@dv/scripts/run_sim.sh fetch-$* $(LOG_DIR) $(FETCH_SEED_$*) tb $(FETCH_FILES) \
	  $(FETCH_PARAMS_$(lastword $(subst -, ,$*))) $(FETCH_MODE_$(firstword $(subst -, ,$*)))
