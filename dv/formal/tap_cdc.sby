[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -I include --top smb_tap_cdc smb_tap_cdc.v smb_sync.v tap_cdc_formal.sv
prep -top smb_tap_cdc

[files]
include/smb_defs.vh ../../rtl/include/smb_defs.vh
include/smb_regs.vh ../../rtl/include/smb_regs.vh
../../rtl/smb_tap_cdc.v
../../rtl/smb_sync.v
tap_cdc_formal.sv
