# Elaboration checks, run after read_slang

# read_slang already picked the tops, so keep every module it marked instead of only the last one
setattr -mod -unset top
hierarchy -check
proc
opt_clean

# Latches, combinational loops, undriven and multiply driven nets
select -assert-none t:$dlatch t:$adlatch t:$sr t:$dlatchsr t:$_DLATCH_* t:$_SR_*
check -assert
stat
