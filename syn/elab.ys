# DESIGN READ BY THE CALLER
hierarchy -check
proc
flatten
opt_clean

# STRUCTURAL CHECKS
check -assert -nolatches
stat
