# Coarse synthesis of the full-size block for the multiplier and RAM counts.
read_slang -f rtl/gsic.f --top gsic_top
synth -top gsic_top -flatten -run :fine
tee -o build/syn/stat.txt stat -width
tee -o build/syn/mul_wide.txt select -count t:$mul r:A_WIDTH>8 %i
tee -a build/syn/mul_wide.txt select -count t:$mul r:B_WIDTH>8 %i
tee -a build/syn/mul_wide.txt select -count t:$mul r:A_WIDTH>8 %i r:B_WIDTH>8 %i
