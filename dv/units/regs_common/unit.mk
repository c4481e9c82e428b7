# The common register slave modules and their checkers, shared by both register units
REGS_COMMON_FILES := rtl/common/csw_axil_slave.v rtl/common/csw_byte_merge.v \
  rtl/common/csw_desc_queue.v rtl/common/csw_done_queue.v \
  dv/checkers/csw_axil_slave_checker.sv dv/checkers/csw_axil_slave_bind.sv \
  dv/checkers/csw_desc_queue_checker.sv dv/checkers/csw_desc_queue_bind.sv \
  dv/checkers/csw_done_queue_checker.sv dv/checkers/csw_done_queue_bind.sv
REGS_COMMON_TB_FILES := dv/common/csw_bus_if.sv dv/common/csw_register_pkg.sv

REGS_COMMON_TESTS := regs-common-slave regs-common-queues regs-common-overlap

TESTS += $(REGS_COMMON_TESTS)

$(addprefix test-,$(REGS_COMMON_TESTS)): test-%:
	@dv/scripts/run_sim.sh $* $(LOG_DIR) 41 tb +incdir+rtl/include $(REGS_COMMON_FILES) \
	  $(REGS_COMMON_TB_FILES) dv/units/regs_common/tb_regs_common.sv \
	  -GSCENARIO=$(if $(findstring -slave,$*),0,$(if $(findstring -queues,$*),1,2))
