# ============================================================================
# build.mk : scheduler unit bench, full tile
# ============================================================================
UNIT_TOP    := smb_scheduler
UNIT_VFLAGS := -GNUM_A=24 -GNUM_B=16 -GNUM_C=6 -GNUM_D=2 \
               rtl/smb_scheduler.v \
               rtl/sva/smb_scheduler_checker.sv
UNIT_CPP    := dv/unit/scheduler/tb_scheduler.cpp \
               dv/unit/scheduler/sched_model.cpp
UNIT_CFLAGS := -DSMB_CFG_FULL -I$(CURDIR)/dv/unit/scheduler
