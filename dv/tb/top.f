-f rtl/gsic.f
+incdir+rtl
dv/tb/gsic_tb_pkg.sv
dv/checkers/gsic_axi4_checker.sv
dv/checkers/gsic_axil_checker.sv
dv/checkers/gsic_top_bind.sv
dv/checkers/gsic_rready_bind.sv
dv/checkers/gsic_soft_bind.sv
dv/checkers/gsic_cut_checker.sv
dv/checkers/gsic_wplace_checker.sv
dv/checkers/gsic_prior_checker.sv
dv/checkers/gsic_soft_port_checker.sv
dv/checkers/gsic_rready_checker.sv
dv/checkers/gsic_regs_checker.sv
dv/checkers/gsic_irq_checker.sv
dv/checkers/gsic_status_checker.sv
dv/checkers/gsic_fv_track.sv
dv/checkers/gsic_fv_soft_ref.sv
dv/checkers/gsic_fv_pbuf_ref.sv
dv/checkers/gsic_rd_checker.sv
dv/checkers/gsic_wr_checker.sv
dv/checkers/gsic_sched_checker.sv
dv/checkers/gsic_buf_checker.sv
dv/checkers/gsic_array_checker.sv
dv/checkers/gsic_ldl_checker.sv
dv/checkers/gsic_recip_checker.sv
dv/checkers/gsic_order_checker.sv
dv/checkers/gsic_sic_checker.sv
dv/checkers/gsic_llr_checker.sv
dv/checkers/gsic_soft_checker.sv
dv/checkers/gsic_fifo_checker.sv
dv/checkers/gsic_state_checker.sv
dv/checkers/gsic_core_checker.sv
dv/tb/gsic_axi_mem.sv
dv/tb/gsic_fw_model.sv
dv/tb/gsic_slot_producer.sv
dv/tb/gsic_scoreboard.sv
dv/tb/gsic_tb_top.sv
