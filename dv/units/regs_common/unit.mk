# The common register slave modules and their checkers, shared by both register units
REGS_COMMON_FILES := rtl/common/csw_axil_slave.v rtl/common/csw_byte_merge.v \
  rtl/common/csw_desc_queue.v rtl/common/csw_done_queue.v \
  dv/checkers/csw_axil_slave_checker.sv dv/checkers/csw_axil_slave_bind.sv \
  dv/checkers/csw_desc_queue_checker.sv dv/checkers/csw_desc_queue_bind.sv \
  dv/checkers/csw_done_queue_checker.sv dv/checkers/csw_done_queue_bind.sv
