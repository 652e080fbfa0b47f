# Elaboration checks

proc
opt_clean

# Reject inferred latches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# Reject loops, undriven and multiply driven nets
flatten
opt_clean
check -assert
