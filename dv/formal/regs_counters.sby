# Proves the saturating counters of gsic_regs at their full 32 bits, unbounded by k-induction: BUSY_CYCLES counts exactly the busy cycles, stops at all ones and is kept by a queue reset, and the job's cycle count starts at 0, counts while the job runs, stops at all ones and reaches the completion entry unchanged.
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D FV_COUNTERS --top gsic_fv_regs gsic_regs_axil.v gsic_regs_cpl.v gsic_regs_desc.v gsic_regs_ring.v gsic_regs.v gsic_fv_regs.sv
prep -top gsic_fv_regs
flatten
cutpoint w:u_regs.reg_rd_data
opt_clean
setundef -anyseq

[files]
rtl/gsic_defs.vh
rtl/gsic_regs_axil.v
rtl/gsic_regs_cpl.v
rtl/gsic_regs_desc.v
rtl/gsic_regs_ring.v
rtl/gsic_regs.v
dv/formal/gsic_fv_regs.sv
