[tasks]
account
diag

[options]
mode prove
account: depth 8
diag: depth 16

[engines]
account: smtbmc boolector
diag: smtbmc boolector

[script]
account: read_slang -I include -G NUM_A=1 -G NUM_B=1 -G NUM_C=1 -G NUM_D=1 --top smb_diag_log smb_diag_log.v smb_fail_tree.v smb_log_regs.v smb_ram_1r1w.v smb_bitmap_stream.v diag_log_formal.sv
diag: read_slang -I include -D DIAG_CHECK -G NUM_A=1 -G NUM_B=1 -G NUM_C=1 -G NUM_D=1 --top smb_diag_log smb_diag_log.v smb_fail_tree.v smb_log_regs.v smb_ram_1r1w.v smb_bitmap_stream.v diag_log_formal.sv
prep -top smb_diag_log
flatten
# The record store carries data only, so its read port is left free.
cutpoint t:$mem_v2

[files]
include/smb_defs.vh ../../rtl/include/smb_defs.vh
include/smb_regs.vh ../../rtl/include/smb_regs.vh
../../rtl/smb_diag_log.v
../../rtl/smb_fail_tree.v
../../rtl/smb_log_regs.v
../../rtl/smb_ram_1r1w.v
../../rtl/smb_bitmap_stream.v
diag_log_formal.sv
