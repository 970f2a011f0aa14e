// Miter of gsic_rd_land and its M24 mutant (reset value of cur_len_reg)
module gsic_miter_m24 (
    clk,
    rst_in,
    run,
    flush,
    job_start,
    cfg_ant,
    cfg_layers,
    m_axi_rvalid,
    m_axi_rdata,
    m_axi_rresp,
    tag_valid,
    tag_h,
    tag_y,
    tag_bank,
    tag_prb,
    tag_re,
    tag_pos,
    tag_len,
    y_ready,
    cfg_prb_first,
    tag_p,
    tag_e,
    stream_bytes,
    stream_q0,
    stream_r0,
    stream_qp,
    stream_rp,
    stream_res,
    pb_reserve,
    pb_reserve_beats,
    pb_ready
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  localparam NUM_ANT = 64;
  localparam LEN_W = 2;
  localparam POS_W = 17;
  localparam LANE_DATA_W = NUM_ANT * CPX_SAMPLE_W;
  localparam BURST_W = 3;
  localparam SLOT_COUNT_W = 4;
  localparam BYTE_W = 8;
  localparam QUOT_W = 7;
  localparam QP_W = 3;
  localparam RE_PRB_W = 8;

  input wire clk;
  input wire rst_in;
  input wire run;
  input wire flush;
  input wire job_start;
  input wire [ANT_CODE_W-1:0] cfg_ant;
  input wire [LAYER_W-1:0] cfg_layers;
  input wire m_axi_rvalid;
  input wire [AXI_DATA_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire tag_valid;
  input wire tag_h;
  input wire tag_y;
  input wire tag_bank;
  input wire [PRB_W-1:0] tag_prb;
  input wire [RE_W-1:0] tag_re;
  input wire [POS_W-1:0] tag_pos;
  input wire [LEN_W-1:0] tag_len;
  input wire y_ready;
  input wire [PRB_W-1:0] cfg_prb_first;
  input wire tag_p;
  input wire tag_e;
  input wire [BYTE_W-1:0] stream_bytes;
  input wire [QUOT_W-1:0] stream_q0;
  input wire [QUOT_W-1:0] stream_r0;
  input wire [QP_W-1:0] stream_qp;
  input wire [RE_PRB_W-1:0] stream_rp;
  input wire [RE_PRB_W-1:0] stream_res;
  input wire pb_reserve;
  input wire [BURST_W-1:0] pb_reserve_beats;
  input wire pb_ready;

  // Reset in the first cycle, free afterwards
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire rst_n = started && rst_in;

  wire gold_m_axi_rready;
  wire gold_tag_pop;
  wire gold_desc_rsp_valid;
  wire gold_desc_rsp_err;
  wire [DESC_W-1:0] gold_desc_rsp_data;
  wire gold_h_wr_valid;
  wire gold_h_wr_bank;
  wire [LAYER_IDX_W-1:0] gold_h_wr_col;
  wire gold_h_wr_seg;
  wire [AXI_DATA_W-1:0] gold_h_wr_data;
  wire gold_y_valid;
  wire gold_y_cut;
  wire [LANE_DATA_W-1:0] gold_y_data;
  wire gold_y_pop;
  wire gold_ret_valid;
  wire gold_ret_h;
  wire gold_ret_job;
  wire gold_ret_bank;
  wire gold_ret_err;
  wire gold_cut_valid;
  wire [RE_W-1:0] gold_cut_re;
  wire [PRB_W-1:0] gold_cut_prb;
  wire [SLOT_COUNT_W-1:0] gold_pb_free_slots;
  wire gold_pb_valid;
  wire [AXI_DATA_W-1:0] gold_pb_data;
  wire [AXI_DATA_W-1:0] gold_land_data;
  wire gold_est_write;
  wire gold_est_drop;
  wire gold_est_first;
  wire [EST_OFFSET_W-1:0] gold_est_offset;
  wire [RE_W-1:0] gold_est_re;

  wire mutant_m_axi_rready;
  wire mutant_tag_pop;
  wire mutant_desc_rsp_valid;
  wire mutant_desc_rsp_err;
  wire [DESC_W-1:0] mutant_desc_rsp_data;
  wire mutant_h_wr_valid;
  wire mutant_h_wr_bank;
  wire [LAYER_IDX_W-1:0] mutant_h_wr_col;
  wire mutant_h_wr_seg;
  wire [AXI_DATA_W-1:0] mutant_h_wr_data;
  wire mutant_y_valid;
  wire mutant_y_cut;
  wire [LANE_DATA_W-1:0] mutant_y_data;
  wire mutant_y_pop;
  wire mutant_ret_valid;
  wire mutant_ret_h;
  wire mutant_ret_job;
  wire mutant_ret_bank;
  wire mutant_ret_err;
  wire mutant_cut_valid;
  wire [RE_W-1:0] mutant_cut_re;
  wire [PRB_W-1:0] mutant_cut_prb;
  wire [SLOT_COUNT_W-1:0] mutant_pb_free_slots;
  wire mutant_pb_valid;
  wire [AXI_DATA_W-1:0] mutant_pb_data;
  wire [AXI_DATA_W-1:0] mutant_land_data;
  wire mutant_est_write;
  wire mutant_est_drop;
  wire mutant_est_first;
  wire [EST_OFFSET_W-1:0] mutant_est_offset;
  wire [RE_W-1:0] mutant_est_re;

  gsic_rd_land #(
      .NUM_ANT(NUM_ANT)
  ) u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .flush(flush),
      .job_start(job_start),
      .cfg_ant(cfg_ant),
      .cfg_layers(cfg_layers),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .tag_valid(tag_valid),
      .tag_h(tag_h),
      .tag_y(tag_y),
      .tag_bank(tag_bank),
      .tag_prb(tag_prb),
      .tag_re(tag_re),
      .tag_pos(tag_pos),
      .tag_len(tag_len),
      .y_ready(y_ready),
      .m_axi_rready(gold_m_axi_rready),
      .tag_pop(gold_tag_pop),
      .desc_rsp_valid(gold_desc_rsp_valid),
      .desc_rsp_err(gold_desc_rsp_err),
      .desc_rsp_data(gold_desc_rsp_data),
      .h_wr_valid(gold_h_wr_valid),
      .h_wr_bank(gold_h_wr_bank),
      .h_wr_col(gold_h_wr_col),
      .h_wr_seg(gold_h_wr_seg),
      .h_wr_data(gold_h_wr_data),
      .y_valid(gold_y_valid),
      .y_cut(gold_y_cut),
      .y_data(gold_y_data),
      .y_pop(gold_y_pop),
      .ret_valid(gold_ret_valid),
      .ret_h(gold_ret_h),
      .ret_job(gold_ret_job),
      .ret_bank(gold_ret_bank),
      .ret_err(gold_ret_err),
      .cut_valid(gold_cut_valid),
      .cut_re(gold_cut_re),
      .cut_prb(gold_cut_prb),
      .cfg_prb_first(cfg_prb_first),
      .tag_p(tag_p),
      .stream_bytes(stream_bytes),
      .stream_q0(stream_q0),
      .stream_r0(stream_r0),
      .stream_qp(stream_qp),
      .stream_rp(stream_rp),
      .stream_res(stream_res),
      .pb_reserve(pb_reserve),
      .pb_reserve_beats(pb_reserve_beats),
      .pb_free_slots(gold_pb_free_slots),
      .pb_valid(gold_pb_valid),
      .pb_ready(pb_ready),
      .pb_data(gold_pb_data),
      .tag_e(tag_e),
      .land_data(gold_land_data),
      .est_write(gold_est_write),
      .est_drop(gold_est_drop),
      .est_first(gold_est_first),
      .est_offset(gold_est_offset),
      .est_re(gold_est_re)
  );

  gsic_rd_land_mutant #(
      .NUM_ANT(NUM_ANT)
  ) u_mutant (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .flush(flush),
      .job_start(job_start),
      .cfg_ant(cfg_ant),
      .cfg_layers(cfg_layers),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .tag_valid(tag_valid),
      .tag_h(tag_h),
      .tag_y(tag_y),
      .tag_bank(tag_bank),
      .tag_prb(tag_prb),
      .tag_re(tag_re),
      .tag_pos(tag_pos),
      .tag_len(tag_len),
      .y_ready(y_ready),
      .m_axi_rready(mutant_m_axi_rready),
      .tag_pop(mutant_tag_pop),
      .desc_rsp_valid(mutant_desc_rsp_valid),
      .desc_rsp_err(mutant_desc_rsp_err),
      .desc_rsp_data(mutant_desc_rsp_data),
      .h_wr_valid(mutant_h_wr_valid),
      .h_wr_bank(mutant_h_wr_bank),
      .h_wr_col(mutant_h_wr_col),
      .h_wr_seg(mutant_h_wr_seg),
      .h_wr_data(mutant_h_wr_data),
      .y_valid(mutant_y_valid),
      .y_cut(mutant_y_cut),
      .y_data(mutant_y_data),
      .y_pop(mutant_y_pop),
      .ret_valid(mutant_ret_valid),
      .ret_h(mutant_ret_h),
      .ret_job(mutant_ret_job),
      .ret_bank(mutant_ret_bank),
      .ret_err(mutant_ret_err),
      .cut_valid(mutant_cut_valid),
      .cut_re(mutant_cut_re),
      .cut_prb(mutant_cut_prb),
      .cfg_prb_first(cfg_prb_first),
      .tag_p(tag_p),
      .stream_bytes(stream_bytes),
      .stream_q0(stream_q0),
      .stream_r0(stream_r0),
      .stream_qp(stream_qp),
      .stream_rp(stream_rp),
      .stream_res(stream_res),
      .pb_reserve(pb_reserve),
      .pb_reserve_beats(pb_reserve_beats),
      .pb_free_slots(mutant_pb_free_slots),
      .pb_valid(mutant_pb_valid),
      .pb_ready(pb_ready),
      .pb_data(mutant_pb_data),
      .tag_e(tag_e),
      .land_data(mutant_land_data),
      .est_write(mutant_est_write),
      .est_drop(mutant_est_drop),
      .est_first(mutant_est_first),
      .est_offset(mutant_est_offset),
      .est_re(mutant_est_re)
  );

  // Every output equal in every cycle
  always @* begin
    assert (gold_m_axi_rready == mutant_m_axi_rready);
    assert (gold_tag_pop == mutant_tag_pop);
    assert (gold_desc_rsp_valid == mutant_desc_rsp_valid);
    assert (gold_desc_rsp_err == mutant_desc_rsp_err);
    assert (gold_desc_rsp_data == mutant_desc_rsp_data);
    assert (gold_h_wr_valid == mutant_h_wr_valid);
    assert (gold_h_wr_bank == mutant_h_wr_bank);
    assert (gold_h_wr_col == mutant_h_wr_col);
    assert (gold_h_wr_seg == mutant_h_wr_seg);
    assert (gold_h_wr_data == mutant_h_wr_data);
    assert (gold_y_valid == mutant_y_valid);
    assert (gold_y_cut == mutant_y_cut);
    assert (gold_y_data == mutant_y_data);
    assert (gold_y_pop == mutant_y_pop);
    assert (gold_ret_valid == mutant_ret_valid);
    assert (gold_ret_h == mutant_ret_h);
    assert (gold_ret_job == mutant_ret_job);
    assert (gold_ret_bank == mutant_ret_bank);
    assert (gold_ret_err == mutant_ret_err);
    assert (gold_cut_valid == mutant_cut_valid);
    assert (gold_cut_re == mutant_cut_re);
    assert (gold_cut_prb == mutant_cut_prb);
    assert (gold_pb_free_slots == mutant_pb_free_slots);
    assert (gold_pb_valid == mutant_pb_valid);
    assert (gold_pb_data == mutant_pb_data);
    assert (gold_land_data == mutant_land_data);
    assert (gold_est_write == mutant_est_write);
    assert (gold_est_drop == mutant_est_drop);
    assert (gold_est_first == mutant_est_first);
    assert (gold_est_offset == mutant_est_offset);
    assert (gold_est_re == mutant_est_re);
  end

  // Induction strengthening: the two copies hold the same state, except that
  // cur_len_reg may differ until the first beat of a burst has been taken
  integer word;
  always @* begin
    if (u_gold.r0_valid_reg || u_gold.r_beat_reg != 0)
      assert (u_gold.cur_len_reg == u_mutant.cur_len_reg);
    assert (u_gold.r0_valid_reg == u_mutant.r0_valid_reg);
    assert (u_gold.r_beat_reg == u_mutant.r_beat_reg);
    assert (u_gold.cur_h_reg == u_mutant.cur_h_reg);
    assert (u_gold.cur_y_reg == u_mutant.cur_y_reg);
    assert (u_gold.cur_bank_reg == u_mutant.cur_bank_reg);
    assert (u_gold.cur_beat_reg == u_mutant.cur_beat_reg);
    assert (u_gold.pos_reg == u_mutant.pos_reg);
    assert (u_gold.cur_err_reg == u_mutant.cur_err_reg);
    assert (u_gold.h_second_reg == u_mutant.h_second_reg);
    assert (u_gold.ret_valid_reg == u_mutant.ret_valid_reg);
    assert (u_gold.ret_h_reg == u_mutant.ret_h_reg);
    assert (u_gold.ret_job_reg == u_mutant.ret_job_reg);
    assert (u_gold.ret_bank_reg == u_mutant.ret_bank_reg);
    assert (u_gold.ret_err_reg == u_mutant.ret_err_reg);
    assert (u_gold.cut_valid_reg == u_mutant.cut_valid_reg);
    assert (u_gold.cut_re_reg == u_mutant.cut_re_reg);
    assert (u_gold.cut_prb_reg == u_mutant.cut_prb_reg);
    assert (u_gold.desc_valid_reg == u_mutant.desc_valid_reg);
    assert (u_gold.h_wr_valid_reg == u_mutant.h_wr_valid_reg);
    assert (u_gold.ant16_reg == u_mutant.ant16_reg);
    assert (u_gold.ant32_reg == u_mutant.ant32_reg);
    assert (u_gold.r0_data_reg == u_mutant.r0_data_reg);
    assert (u_gold.r0_err_reg == u_mutant.r0_err_reg);
    assert (u_gold.cur_prb_reg == u_mutant.cur_prb_reg);
    assert (u_gold.cur_re_reg == u_mutant.cur_re_reg);
    assert (u_gold.desc_err_reg == u_mutant.desc_err_reg);
    assert (u_gold.desc_data_reg == u_mutant.desc_data_reg);
    assert (u_gold.h_wr_bank_reg == u_mutant.h_wr_bank_reg);
    assert (u_gold.h_wr_col_reg == u_mutant.h_wr_col_reg);
    assert (u_gold.h_wr_seg_reg == u_mutant.h_wr_seg_reg);
    assert (u_gold.h_wr_data_reg == u_mutant.h_wr_data_reg);
    assert (u_gold.cur_p_reg == u_mutant.cur_p_reg);
    assert (u_gold.cur_e_reg == u_mutant.cur_e_reg);
    assert (u_gold.pf_reg == u_mutant.pf_reg);
    assert (u_gold.pf_rem_reg == u_mutant.pf_rem_reg);
    assert (u_gold.p_prb_reg == u_mutant.p_prb_reg);
    assert (u_gold.p_re_reg == u_mutant.p_re_reg);
    assert (u_gold.u_pbuf.free_reg == u_mutant.u_pbuf.free_reg);
    assert (u_gold.u_pbuf.reserved_reg == u_mutant.u_pbuf.reserved_reg);
    assert (u_gold.u_pbuf.stored_reg == u_mutant.u_pbuf.stored_reg);
    assert (u_gold.u_pbuf.wr_ptr_reg == u_mutant.u_pbuf.wr_ptr_reg);
    assert (u_gold.u_pbuf.rd_ptr_reg == u_mutant.u_pbuf.rd_ptr_reg);
    assert (u_gold.u_pbuf.out_valid_reg == u_mutant.u_pbuf.out_valid_reg);
    assert (u_gold.u_pbuf.rd_ptr_reg < PBUF_BEATS);
    assert (u_gold.u_pbuf.wr_ptr_reg < PBUF_BEATS);
    assert (u_gold.u_ybuf.wr_ptr_reg == u_mutant.u_ybuf.wr_ptr_reg);
    assert (u_gold.u_ybuf.rd_ptr_reg == u_mutant.u_ybuf.rd_ptr_reg);
    assert (u_gold.u_ybuf.land_count_reg == u_mutant.u_ybuf.land_count_reg);
    assert (u_gold.u_ybuf.read_pending_reg == u_mutant.u_ybuf.read_pending_reg);
    assert (u_gold.u_ybuf.out_wr_ptr_reg == u_mutant.u_ybuf.out_wr_ptr_reg);
    assert (u_gold.u_ybuf.out_rd_ptr_reg == u_mutant.u_ybuf.out_rd_ptr_reg);
    assert (u_gold.u_ybuf.out_count_reg == u_mutant.u_ybuf.out_count_reg);
    assert (u_gold.u_ybuf.half_reg == u_mutant.u_ybuf.half_reg);
    assert (u_gold.u_ybuf.out_re_reg == u_mutant.u_ybuf.out_re_reg);
    assert (u_gold.u_ybuf.have_re_reg == u_mutant.u_ybuf.have_re_reg);
    assert (u_gold.u_ybuf.at_cut_reg == u_mutant.u_ybuf.at_cut_reg);
    assert (u_gold.u_ybuf.rd_ptr_reg < 5'd24);
    assert (u_gold.u_ybuf.wr_ptr_reg < 5'd24);
    for (word = 0; word < 4; word = word + 1) begin
      assert (u_gold.u_ybuf.out_beat[word] == u_mutant.u_ybuf.out_beat[word]);
    end
    for (word = 0; word < 24; word = word + 1) begin
      assert (u_gold.u_ybuf.u_land_ram.g_model.mem[word] == u_mutant.u_ybuf.u_land_ram.g_model.mem[word]);
    end
    assert (u_gold.u_ybuf.u_land_ram.g_model.rd_data_reg == u_mutant.u_ybuf.u_land_ram.g_model.rd_data_reg);
    for (word = 0; word < PBUF_BEATS; word = word + 1) begin
      assert (u_gold.u_pbuf.u_ram.g_model.mem[word] == u_mutant.u_pbuf.u_ram.g_model.mem[word]);
    end
    assert (u_gold.u_pbuf.u_ram.g_model.rd_data_reg == u_mutant.u_pbuf.u_ram.g_model.rd_data_reg);
  end
endmodule
