# Coarse synthesis of the full-size block for the multiplier and RAM counts.
# Counted before alumacc, which folds every $mul into $macc cells.
read_slang -f rtl/gsic.f --top gsic_top
hierarchy -check -top gsic_top
proc
flatten
opt_expr
opt_clean
opt -nodffe -nosdff
wreduce
peepopt
opt_clean
tee -o build/syn/mul_all.txt select -count t:$mul
tee -o build/syn/mul_wide.txt select -count t:$mul r:A_WIDTH>8 r:B_WIDTH>8 %u %i
memory -nomap
opt_clean
tee -o build/syn/stat.txt stat -width
