# ============================================================================
# build.mk : fuse link unit testbench sources
# ============================================================================
# The link properties of the formal harness are bound to every link of the
# three-unit ring.

UNIT_TOP    := tb_link_top
UNIT_VFLAGS := rtl/smb_fuse_link.v \
               rtl/smb_sync.v \
               rtl/smb_reset_sync.v \
               dv/formal/fuse_link_formal.sv \
               dv/unit/link/tb_link_top.sv
UNIT_CPP    := dv/unit/link/tb_link.cpp \
               dv/unit/link/link_bench.cpp \
               dv/unit/link/link_board.cpp
UNIT_CFLAGS := -O2
