+incdir+rtl
rtl/gsic_ram_1r1w.v
rtl/gsic_ram_sp.v
rtl/gsic_fifo.v
rtl/gsic_array.v
rtl/gsic_array_add.v
rtl/gsic_array_rank.v
rtl/gsic_array_lane.v
rtl/gsic_array_norm.v
rtl/gsic_array_tree.v
rtl/gsic_buf.v
rtl/gsic_ldl.v
rtl/gsic_ldl_lane.v
rtl/gsic_ldl_mem.v
rtl/gsic_ldl_pipe.v
rtl/gsic_ldl_seq.v
rtl/gsic_llr.v
rtl/gsic_llr_bit.v
rtl/gsic_order.v
rtl/gsic_order_chain.v
rtl/gsic_order_csd.v
rtl/gsic_order_filter.v
rtl/gsic_order_tree.v
rtl/gsic_order_weight.v
rtl/gsic_rd.v
rtl/gsic_rd_burst.v
rtl/gsic_rd_hwin.v
rtl/gsic_rd_issue.v
rtl/gsic_rd_land.v
rtl/gsic_rd_ybuf.v
rtl/gsic_rd_ywin.v
rtl/gsic_rd_pwin.v
rtl/gsic_rd_pbuf.v
rtl/gsic_rd_est.v
rtl/gsic_recip.v
rtl/gsic_regs.v
rtl/gsic_regs_axil.v
rtl/gsic_regs_cpl.v
rtl/gsic_regs_desc.v
rtl/gsic_regs_ring.v
rtl/gsic_sched.v
rtl/gsic_soft_tanh.v
rtl/gsic_soft_unpack.v
rtl/gsic_soft_symbol.v
rtl/gsic_soft_queue.v
rtl/gsic_soft_est.v
rtl/gsic_soft_load.v
rtl/gsic_soft_scale.v
rtl/gsic_soft_sinr.v
rtl/gsic_soft.v
rtl/gsic_sic.v
rtl/gsic_sic_fetch.v
rtl/gsic_sic_lane.v
rtl/gsic_sic_loop.v
rtl/gsic_sic_reorder.v
rtl/gsic_core.v
rtl/gsic_wr.v
rtl/gsic_top.v
