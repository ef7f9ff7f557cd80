# ============================================================================
# build.mk : RA slice unit testbench sources
# ============================================================================
# The slice and its submodules are found by module name under rtl/, and the
# slice checker is bound to both instances.

UNIT_TOP    := tb_ra_top
UNIT_VFLAGS := -y rtl \
               rtl/sva/smb_ra_checker.sv \
               dv/unit/ra/tb_ra_top.sv
UNIT_CPP    := dv/unit/ra/tb_ra.cpp \
               dv/unit/ra/ra_bench.cpp \
               dv/unit/ra/ra_maps.cpp \
               dv/model/repair_model.cpp \
               dv/model/march_model.cpp \
               dv/model/ecc_model.cpp \
               dv/tb/mem_model.cpp
UNIT_CFLAGS := -O2
