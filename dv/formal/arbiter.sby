[tasks]
route
apb_wait
tap_wait

[options]
mode prove
depth 8

[engines]
smtbmc boolector

[script]
route:    read_slang -I include smb_cmd_arbiter.v arbiter_formal.sv --top smb_cmd_arbiter
apb_wait: read_slang -I include -D APB_WAITS smb_cmd_arbiter.v arbiter_formal.sv --top smb_cmd_arbiter
tap_wait: read_slang -I include -D TAP_WAITS smb_cmd_arbiter.v arbiter_formal.sv --top smb_cmd_arbiter
prep -top smb_cmd_arbiter

[files]
include/smb_defs.vh ../../rtl/include/smb_defs.vh
include/smb_regs.vh ../../rtl/include/smb_regs.vh
../../rtl/smb_cmd_arbiter.v
arbiter_formal.sv
