[tasks]
shape_a
shape_b

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
shape_a: read_slang -I include -G CELLS=10 -G ROW_BITS=10 -G IO_IDX_W=7 -G SPARE_ROWS=2 -G SPARE_IO=2 --top smb_ra_table smb_ra_table.v ra_slice_table_formal.sv
shape_b: read_slang -I include -G CELLS=6 -G ROW_BITS=9 -G IO_IDX_W=8 -G SPARE_ROWS=1 -G SPARE_IO=2 --top smb_ra_table smb_ra_table.v ra_slice_table_formal.sv
prep -top smb_ra_table

[files]
include/smb_defs.vh ../../rtl/include/smb_defs.vh
include/smb_count_sat.vh ../../rtl/include/smb_count_sat.vh
../../rtl/smb_ra_table.v
ra_slice_table_formal.sv
