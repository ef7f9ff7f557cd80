# ============================================================================
# elab.ys : latch, loop and driver checks after read_slang
# ============================================================================

# Hierarchy
hierarchy -check -top smb_top
proc

# Loops, drivers and latches
check -assert -nolatches

# $sr is not covered by -nolatches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
