+incdir+rtl
rtl/gsic_ram_1r1w.v
rtl/gsic_ram_sp.v
rtl/gsic_fifo.v
rtl/gsic_regs.v
rtl/gsic_rd.v
rtl/gsic_wr.v
rtl/gsic_sched.v
rtl/gsic_buf.v
rtl/gsic_array.v
rtl/gsic_ldl.v
rtl/gsic_recip.v
rtl/gsic_order.v
rtl/gsic_sic.v
rtl/gsic_llr.v
rtl/gsic_top.v
