# ============================================================================
# build.mk : controller unit testbench sources
# ============================================================================
# Paths are relative to the repository root. The top Makefile builds the
# bench as build/unit/controller/tb_controller with the checker bound.

UNIT_TOP    := smb_controller
UNIT_VFLAGS := rtl/smb_controller.v \
               rtl/smb_ctrl_lane.v \
               rtl/smb_sequencer.v \
               rtl/smb_step_ctl.v \
               rtl/smb_tp_rules.v \
               rtl/smb_addr_lane.v \
               rtl/smb_data_gen.v \
               rtl/smb_march_rom.v \
               rtl/smb_ram_1r1w.v \
               rtl/sva/smb_controller_checker.sv \
               rtl/sva/smb_lane_ecc_checker.sv
UNIT_CPP    := dv/unit/controller/tb_controller.cpp
UNIT_CFLAGS := -O2
