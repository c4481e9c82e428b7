INDEX_FILES := +incdir+rtl/include rtl/common/csw_fifo.v rtl/common/csw_skid.v \
  rtl/csw_index_setup.v rtl/csw_index.v dv/checkers/csw_index_checker.sv \
  dv/checkers/csw_index_bind.sv dv/checkers/csw_fifo_checker.sv dv/checkers/csw_fifo_bind.sv \
  dv/checkers/csw_skid_checker.sv dv/checkers/csw_skid_bind.sv dv/units/index/tb_csw_index.sv
INDEX_LARGE := -GLANES=16 -GSHARED_BINS=4096
INDEX_SMALL := -GLANES=4 -GSHARED_BINS=1024
INDEX_TESTS := index-histogram-large index-histogram-small index-spectral-large index-spectral-small \
  index-throughput-large index-throughput-small index-reset-large index-reset-small

TESTS += $(INDEX_TESTS)

index_build = $(if $(findstring -large,$(1)),$(INDEX_LARGE),$(INDEX_SMALL))
index_mode = $(if $(findstring -spectral-,$(1)),1,0)
index_rate = $(if $(findstring -throughput-,$(1)),1,0)
index_reset = $(if $(findstring -reset-,$(1)),1,0)
index_seed = $(if $(findstring -large,$(1)),21,22)

$(addprefix test-,$(INDEX_TESTS)): test-%:
	@dv/scripts/run_sim.sh $* $(LOG_DIR) $(call index_seed,$*) tb $(INDEX_FILES) \
	  $(call index_build,$*) -GSPECTRAL=$(call index_mode,$*) -GTHROUGHPUT=$(call index_rate,$*) \
	  -GRESET=$(call index_reset,$*) -GJOBS=$(if $(findstring -reset-,$*),20,60)
