# Read the whole design and stop on latches, loops and bad drivers.
read_slang -f rtl/gsic.f --top gsic_top
hierarchy -check -top gsic_top
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
stat
