# Proves the AXI4-Lite slave of gsic_regs: every request gets exactly one response within two cycles of its channel being free, no response comes without a request, each access reaches the registers once with its own address and data in the cycle after its later handshake, the timed registers take each write in the next cycle, and nothing is accepted in reset.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top gsic_fv_regs gsic_regs_axil.v gsic_regs_cpl.v gsic_regs_desc.v gsic_regs_ring.v gsic_regs.v gsic_fv_regs.sv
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
