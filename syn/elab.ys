# Checks after the design has been read (the Makefile's elab target reads it
# at each size): stop on latches, loops and bad drivers.
hierarchy -check -top gsic_top
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
stat
