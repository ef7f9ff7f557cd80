[tasks]
admit
budget

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
admit:  read_slang -I include -G NUM_A=1 -G NUM_B=1 -G NUM_C=1 -G NUM_D=1 --top smb_scheduler smb_scheduler.v scheduler_formal.sv
budget: read_slang -I include -D BUDGET_CHECK -G NUM_A=1 -G NUM_B=1 -G NUM_C=1 -G NUM_D=1 --top smb_scheduler smb_scheduler.v scheduler_formal.sv
prep -top smb_scheduler
flatten
delete -output
# budget takes the single winner from admit, so the candidates can be free
budget: cutpoint w:cand_valid_reg w:cand_onehot_reg w:cand_group_reg w:cand_weight_reg w:cand_prog_reg w:cand_lanes_reg w:cand_member_reg
opt_clean

[files]
include/smb_defs.vh ../../rtl/include/smb_defs.vh
../../rtl/smb_scheduler.v
scheduler_formal.sv
