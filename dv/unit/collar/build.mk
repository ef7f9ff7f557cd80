# ============================================================================
# build.mk : collar unit bench sources
# ============================================================================
UNIT_TOP    := tb_collar_top
UNIT_VFLAGS := rtl/smb_collar_sram.v \
               rtl/smb_collar_rf.v \
               rtl/smb_collar_rom.v \
               rtl/smb_data_expand.v \
               rtl/smb_lane_select.v \
               rtl/smb_margin_pin.v \
               rtl/smb_rom_misr.v \
               rtl/smb_comparator.v \
               rtl/smb_ecc_count.v \
               rtl/smb_ecc_decode.v \
               rtl/smb_ecc_lowest.v \
               rtl/smb_ecc_syndrome.v \
               rtl/smb_ecc_tolerate.v \
               rtl/smb_scan_iso.v \
               rtl/smb_tp_hold.v \
               rtl/smb_tp_sig.v \
               rtl/sva/smb_collar_checker.sv \
               dv/unit/collar/tb_collar_top.sv
UNIT_CPP    := dv/unit/collar/tb_collar.cpp \
               dv/unit/collar/collar_shape_a.cpp \
               dv/unit/collar/collar_shape_b.cpp \
               dv/unit/collar/collar_shape_c.cpp \
               dv/unit/collar/collar_shape_d.cpp
