[tasks]
shape_a
shape_b

[options]
mode prove
depth 8

[engines]
smtbmc boolector

[script]
shape_a: read_slang -I include -G DATA_W=72 -G SPARE_IO=2 -G SPARE_ROWS=2 -G ADDR_W=13 -G ROW_BITS=10 -G COL_BITS=3 -G IO_IDX_W=7 -G MACRO_W=74 -G CELLS=10 --top smb_ra_slice smb_ra_slice.v smb_ra_table.v smb_ra_final.v ra_slice_formal.sv
shape_b: read_slang -I include -G DATA_W=144 -G SPARE_IO=2 -G SPARE_ROWS=1 -G ADDR_W=11 -G ROW_BITS=9 -G COL_BITS=2 -G IO_IDX_W=8 -G MACRO_W=146 -G CELLS=6 --top smb_ra_slice smb_ra_slice.v smb_ra_table.v smb_ra_final.v ra_slice_formal.sv
prep -top smb_ra_slice
flatten

[files]
include/smb_defs.vh ../../rtl/include/smb_defs.vh
include/smb_regs.vh ../../rtl/include/smb_regs.vh
include/smb_count_sat.vh ../../rtl/include/smb_count_sat.vh
../../rtl/smb_ra_slice.v
../../rtl/smb_ra_table.v
../../rtl/smb_ra_final.v
ra_slice_formal.sv
