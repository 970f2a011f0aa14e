# Proves the PRB handoff of gsic_sched at four layers, one to three PRBs and one or two symbols, against models of its neighbours: H banks, vbar sets, the Gram store, coefficient sets and z slots change owner only when free (a coefficient set once gsic_sic and gsic_soft have both released it, a vbar set only after the inverse of the PRB that owns it), a SOFT Gram starts only when the vbar set of its PRB is full, every RE is issued once in order, an op offered to the array stays unchanged until it is taken, the job ends only after every RE before the cut has its LLRs, and the sched never idles more than one cycle while no neighbour owes it anything.
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top gsic_fv_sched gsic_sched.v gsic_fv_sched.sv
prep -top gsic_fv_sched
setundef -anyseq

[files]
rtl/gsic_defs.vh
rtl/gsic_sched.v
dv/formal/gsic_fv_sched.sv
