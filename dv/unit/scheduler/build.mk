# ============================================================================
# build.mk : scheduler unit bench, reduced configuration
# ============================================================================
UNIT_TOP    := smb_scheduler
UNIT_VFLAGS := -GNUM_A=4 -GNUM_B=2 -GNUM_C=2 -GNUM_D=2 \
               rtl/smb_scheduler.v \
               rtl/sva/smb_scheduler_checker.sv
UNIT_CPP    := dv/unit/scheduler/tb_scheduler.cpp \
               dv/unit/scheduler/sched_model.cpp
UNIT_CFLAGS := -DSMB_CFG_REDUCED
