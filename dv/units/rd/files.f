-Irtl
rtl/gsic_fifo.v
rtl/gsic_ram_1r1w.v
rtl/gsic_rd_ybuf.v
rtl/gsic_rd_land.v
rtl/gsic_rd_burst.v
rtl/gsic_rd_ywin.v
rtl/gsic_rd_pwin.v
rtl/gsic_rd_pbuf.v
rtl/gsic_rd_est.v
rtl/gsic_rd_hwin.v
rtl/gsic_rd_issue.v
rtl/gsic_rd.v
dv/tb/gsic_tb_pkg.sv
dv/checkers/gsic_fv_track.sv
dv/checkers/gsic_fv_pbuf_ref.sv
dv/checkers/gsic_rd_checker.sv
dv/checkers/gsic_fifo_checker.sv
dv/tb/gsic_axi_mem.sv
dv/units/rd/tb_rd.sv
