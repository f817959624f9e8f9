# =============================================================================
# elab.ys
# Elaboration checks of the whole design
# =============================================================================

hierarchy -check -auto-top
proc
flatten
opt_clean

# Latches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_* t:$_DLATCHSR_*

# Loops, undriven and multiply driven nets
check -assert

stat
