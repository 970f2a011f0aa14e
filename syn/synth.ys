# Coarse synthesis of the full-size block for the multiplier and RAM counts.
read_slang -f rtl/gsic.f --top gsic_top --keep-hierarchy
hierarchy -check -top gsic_top
proc
opt_clean
tee -q -o build/syn/mem_stat.txt stat -top gsic_top

# Every array by module with its shape, and the arrays that have a write port
tee -q -o build/syn/mem_list.txt dump m:*
tee -q -o build/syn/mem_write.txt dump t:$memwr_v2

# Multipliers are counted before alumacc, which folds them into $macc cells
flatten
opt_expr
opt_clean
opt -nodffe -nosdff
wreduce
peepopt
opt_clean
tee -q -o build/syn/mul_all.txt select -count t:$mul
tee -q -o build/syn/mul_wide.txt select -count t:$mul r:A_WIDTH>8 r:B_WIDTH>8 %u %i
