# M26: a zero extension made wider, then truncated to the same seven bits
read_slang -I . --top gsic_ldl_pipe gsic_ldl_pipe.v gsic_ldl_mem.v gsic_ldl_lane.v gsic_ram_1r1w.v
prep -flatten -top gsic_ldl_pipe
memory_map
opt_clean
rename gsic_ldl_pipe gold
design -stash gold

read_slang -I . --top gsic_ldl_pipe gate/gsic_ldl_pipe.v gsic_ldl_mem.v gsic_ldl_lane.v gsic_ram_1r1w.v
prep -flatten -top gsic_ldl_pipe
memory_map
opt_clean
rename gsic_ldl_pipe gate
design -stash gate

# Same-named nets are paired, structurally equal ones merged, the rest proved
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
