# ============================================================================
# build.mk : RA slice unit testbench sources
# ============================================================================
# The slice and its submodules are found by module name under rtl/.

UNIT_TOP    := tb_ra_top
UNIT_VFLAGS := -y rtl \
               dv/unit/ra/tb_ra_top.sv
UNIT_CPP    := dv/unit/ra/tb_ra.cpp \
               dv/unit/ra/ra_bench.cpp \
               dv/unit/ra/ra_maps.cpp \
               dv/model/repair_model.cpp \
               dv/model/march_model.cpp \
               dv/tb/mem_model.cpp
UNIT_CFLAGS := -O2
