// Read landing side of gsic_rd: routes each R beat by the tag of its burst.
// RREADY is decided by the kind of the beat on R, from the tag at the head of
// the tag FIFO: a descriptor, prior or estimate beat always has its room, a y
// beat waits for room in the landing FIFO, and an H beat waits out the
// second column write of a 16-antenna beat. A taken beat always lands in the
// next cycle from the input register, so beats land in R order and nothing
// behind them is ever held. Landing sends the beat to gsic_regs (descriptor
// half), into the H bank (one column and segment per write), into the y
// landing FIFO or, in op SOFT, into the prior buffer or the estimate buffer.
// An error beat sets the cut, the lowest so far wins, and nothing at or past
// it is passed on. A prior beat has no RE in its tag, so we step F, the first
// RE of each prior beat, with its PRB as beats land.
module gsic_rd_land #(
    parameter NUM_ANT = 64
) (
    clk,
    rst_n,
    run,
    flush,
    job_start,
    cfg_ant,
    cfg_layers,
    cfg_prb_first,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rdata,
    m_axi_rresp,
    tag_valid,
    tag_pop,
    tag_h,
    tag_y,
    tag_p,
    tag_e,
    tag_bank,
    tag_prb,
    tag_re,
    tag_pos,
    tag_len,
    desc_rsp_valid,
    desc_rsp_err,
    desc_rsp_data,
    h_wr_valid,
    h_wr_bank,
    h_wr_col,
    h_wr_seg,
    h_wr_data,
    y_valid,
    y_cut,
    y_ready,
    y_data,
    y_pop,
    stream_bytes,
    stream_q0,
    stream_r0,
    stream_qp,
    stream_rp,
    stream_res,
    pb_reserve,
    pb_reserve_beats,
    pb_free_slots,
    pb_valid,
    pb_ready,
    pb_data,
    land_data,
    est_write,
    est_drop,
    est_first,
    est_offset,
    est_re,
    ret_valid,
    ret_h,
    ret_job,
    ret_bank,
    ret_err,
    cut_valid,
    cut_re,
    cut_prb
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LEN_W = 2;
  localparam POS_W = 17;
  localparam HALF_W = AXI_DATA_W / 2;
  localparam LANE_DATA_W = NUM_ANT * CPX_SAMPLE_W;
  localparam BURST_W = 3;
  localparam SLOT_COUNT_W = 4;
  localparam BYTE_W = 8;
  localparam QUOT_W = 7;
  localparam QP_W = 3;
  localparam RE_PRB_W = 8;

  input wire clk;
  input wire rst_n;
  input wire run;
  input wire flush;
  input wire job_start;
  input wire [ANT_CODE_W-1:0] cfg_ant;
  input wire [LAYER_W-1:0] cfg_layers;
  input wire [PRB_W-1:0] cfg_prb_first;

  input wire m_axi_rvalid;
  output wire m_axi_rready;
  input wire [AXI_DATA_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;

  input wire tag_valid;
  output wire tag_pop;
  input wire tag_h;
  input wire tag_y;
  input wire tag_p;
  input wire tag_e;
  input wire tag_bank;
  input wire [PRB_W-1:0] tag_prb;
  input wire [RE_W-1:0] tag_re;
  input wire [POS_W-1:0] tag_pos;
  input wire [LEN_W-1:0] tag_len;

  output wire desc_rsp_valid;
  output wire desc_rsp_err;
  output wire [DESC_W-1:0] desc_rsp_data;

  output wire h_wr_valid;
  output wire h_wr_bank;
  output wire [LAYER_IDX_W-1:0] h_wr_col;
  output wire h_wr_seg;
  output wire [AXI_DATA_W-1:0] h_wr_data;

  output wire y_valid;
  output wire y_cut;
  input wire y_ready;
  output wire [LANE_DATA_W-1:0] y_data;
  output wire y_pop;

  input wire [BYTE_W-1:0] stream_bytes;
  input wire [QUOT_W-1:0] stream_q0;
  input wire [QUOT_W-1:0] stream_r0;
  input wire [QP_W-1:0] stream_qp;
  input wire [RE_PRB_W-1:0] stream_rp;
  input wire [RE_PRB_W-1:0] stream_res;
  input wire pb_reserve;
  input wire [BURST_W-1:0] pb_reserve_beats;
  output wire [SLOT_COUNT_W-1:0] pb_free_slots;
  output wire pb_valid;
  input wire pb_ready;
  output wire [AXI_DATA_W-1:0] pb_data;

  output wire [AXI_DATA_W-1:0] land_data;
  output wire est_write;
  output wire est_drop;
  output wire est_first;
  output wire [EST_OFFSET_W-1:0] est_offset;
  output wire [RE_W-1:0] est_re;

  output wire ret_valid;
  output wire ret_h;
  output wire ret_job;
  output wire ret_bank;
  output wire ret_err;

  output wire cut_valid;
  output wire [RE_W-1:0] cut_re;
  output wire [PRB_W-1:0] cut_prb;

  // Control state
  reg r0_valid_reg;
  reg r0_valid_next;
  reg [LEN_W-1:0] r_beat_reg;
  reg [LEN_W-1:0] r_beat_next;
  reg cur_h_reg;
  reg cur_h_next;
  reg cur_y_reg;
  reg cur_y_next;
  reg cur_p_reg;
  reg cur_p_next;
  reg cur_e_reg;
  reg cur_e_next;
  reg cur_bank_reg;
  reg cur_bank_next;
  reg [LEN_W-1:0] cur_len_reg;
  reg [LEN_W-1:0] cur_len_next;
  reg [LEN_W-1:0] cur_beat_reg;
  reg [LEN_W-1:0] cur_beat_next;
  reg [POS_W-1:0] pos_reg;
  reg [POS_W-1:0] pos_next;
  reg cur_err_reg;
  reg cur_err_next;
  reg h_second_reg;
  reg h_second_next;
  reg ret_valid_reg;
  reg ret_h_reg;
  reg ret_job_reg;
  reg ret_bank_reg;
  reg ret_err_reg;
  reg cut_valid_reg;
  reg cut_valid_next;
  reg [RE_W-1:0] cut_re_reg;
  reg [RE_W-1:0] cut_re_next;
  reg [PRB_W-1:0] cut_prb_reg;
  reg [PRB_W-1:0] cut_prb_next;
  reg desc_valid_reg;
  reg desc_valid_next;
  reg h_wr_valid_reg;
  reg h_wr_valid_next;
  reg ant16_reg;
  reg ant16_next;
  reg ant32_reg;
  reg ant32_next;
  reg [RE_W-1:0] pf_reg;
  reg [RE_W-1:0] pf_next;
  reg [QUOT_W-1:0] pf_rem_reg;
  reg [QUOT_W-1:0] pf_rem_next;
  reg [PRB_W-1:0] p_prb_reg;
  reg [PRB_W-1:0] p_prb_next;
  reg [RE_PRB_W-1:0] p_re_reg;
  reg [RE_PRB_W-1:0] p_re_next;

  // Datapath state
  reg [AXI_DATA_W-1:0] r0_data_reg;
  reg r0_err_reg;
  reg [PRB_W-1:0] cur_prb_reg;
  reg [PRB_W-1:0] cur_prb_next;
  reg [RE_W-1:0] cur_re_reg;
  reg [RE_W-1:0] cur_re_next;
  reg desc_err_reg;
  reg [DESC_W-1:0] desc_data_reg;
  reg h_wr_bank_reg;
  reg [LAYER_IDX_W-1:0] h_wr_col_reg;
  reg h_wr_seg_reg;
  reg [AXI_DATA_W-1:0] h_wr_data_reg;

  wire ybuf_room;
  wire beat_here = r0_valid_reg;
  wire beat_last = (cur_beat_reg == cur_len_reg);
  wire is_desc = !cur_h_reg && !cur_y_reg && !cur_p_reg && !cur_e_reg;

  // Antenna decode, loaded at job_start and held for the job. It takes
  // effect one cycle after job_start, which is safe because no H or y beat
  // of the new job can be here before its first AR has been issued.
  always @* begin
    ant16_next = ant16_reg;
    ant32_next = ant32_reg;
    if (job_start) begin
      ant16_next = (cfg_ant == ANT_16);
      ant32_next = (cfg_ant == ANT_32);
    end
  end

  // H beat placement
  reg [LAYER_IDX_W-1:0] h_col_first;
  wire [LAYER_IDX_W-1:0] h_col_second = {pos_reg[LAYER_IDX_W-2:0], 1'b1};
  wire h_keep = !flush && !r0_err_reg && !(cut_valid_reg && (cur_re_reg >= cut_re_reg));
  wire h_split = ant16_reg && h_keep && ({1'b0, h_col_second} < cfg_layers);

  always @* begin
    if (ant16_reg) begin
      h_col_first = {pos_reg[LAYER_IDX_W-2:0], 1'b0};
    end else if (ant32_reg) begin
      h_col_first = pos_reg[LAYER_IDX_W-1:0];
    end else begin
      h_col_first = pos_reg[LAYER_IDX_W:1];
    end
  end

  // y beat placement
  reg [RE_W-1:0] y_first_re;
  wire y_keep = !flush && !r0_err_reg && !(cut_valid_reg && (y_first_re >= cut_re_reg));

  always @* begin
    if (ant16_reg) begin
      y_first_re = {pos_reg[RE_W-2:0], 1'b0};
    end else if (ant32_reg) begin
      y_first_re = pos_reg[RE_W-1:0];
    end else begin
      y_first_re = pos_reg[POS_W-1:1];
    end
  end

  // Prior beat placement: F and the PRB of F step one beat at a time
  wire p_keep = !flush && !r0_err_reg && !(cut_valid_reg && (pf_reg >= cut_re_reg));
  wire [BYTE_W-1:0] pf_rem_sum = {1'b0, pf_rem_reg} + {1'b0, stream_r0};
  wire pf_carry = (pf_rem_sum >= stream_bytes);
  wire [QUOT_W-1:0] pf_rem_wrapped = pf_rem_sum[QUOT_W-1:0] - stream_bytes[QUOT_W-1:0];
  wire [RE_PRB_W:0] p_re_sum = {1'b0, p_re_reg} + {1'b0, stream_rp};
  wire [RE_PRB_W:0] p_re_sum_carry = {1'b0, p_re_reg} + {1'b0, stream_rp} + 1'b1;
  wire [RE_PRB_W:0] p_re_step = pf_carry ? p_re_sum_carry : p_re_sum;
  wire p_re_wrap = (p_re_step >= {1'b0, stream_res});
  wire [RE_PRB_W-1:0] p_re_wrapped = p_re_step[RE_PRB_W-1:0] - stream_res;

  // Estimate beats carry the first RE of their PRB in the tag, as H beats do,
  // and the first beat of a burst that starts a run keeps the tag's run
  // sideband
  wire e_keep = !flush && !r0_err_reg && !(cut_valid_reg && (cur_re_reg >= cut_re_reg));
  wire e_run_first = (cur_beat_reg == {LEN_W{1'b0}}) && pos_reg[EST_OFFSET_W];

  // Every beat in the input register lands in this cycle. A burst retires to
  // gsic_rd_issue one cycle after its last beat lands, so that the second
  // column of a 16-antenna H beat is in the bank before its fill is counted.
  wire take = beat_here;
  wire retire = take && beat_last;
  wire y_write = take && cur_y_reg && y_keep;
  wire p_land = take && cur_p_reg;
  wire p_write = p_land && p_keep;
  wire e_land = take && cur_e_reg;

  // A 16-antenna H beat whose second column is used writes that column in
  // the next cycle, from the upper half of h_wr_data_reg
  wire h_first = take && cur_h_reg && h_keep;
  wire h_two = take && cur_h_reg && h_split;

  // RREADY by the kind of the beat on R, the head of the tag FIFO. Beats of
  // the other kinds had their room reserved when their burst was issued.
  wire r_take = m_axi_rvalid && m_axi_rready;
  wire r_first = (r_beat_reg == {LEN_W{1'b0}});
  wire r_last = (r_beat_reg == tag_len);
  wire r_room = (tag_y && (flush || ybuf_room)) || (tag_h && !h_two) || (!tag_y && !tag_h);

  assign m_axi_rready = run && tag_valid && r_room;
  assign tag_pop = r_take && r_last;

  // Input register and current tag. The first beat of a burst loads its tag,
  // and the beats that follow step the position as they land.
  always @* begin
    r0_valid_next = r_take;
    r_beat_next   = r_beat_reg;
    cur_h_next    = cur_h_reg;
    cur_y_next    = cur_y_reg;
    cur_p_next    = cur_p_reg;
    cur_e_next    = cur_e_reg;
    cur_bank_next = cur_bank_reg;
    cur_len_next  = cur_len_reg;
    cur_beat_next = cur_beat_reg;
    cur_prb_next  = cur_prb_reg;
    cur_re_next   = cur_re_reg;
    pos_next      = pos_reg;
    cur_err_next  = cur_err_reg;

    if (r_take) begin
      r_beat_next = r_last ? {LEN_W{1'b0}} : r_beat_reg + 1'b1;
    end

    if (take) begin
      cur_beat_next = cur_beat_reg + 1'b1;
      pos_next      = pos_reg + 1'b1;
      cur_err_next  = cur_err_reg || r0_err_reg;
    end

    if (r_take && r_first) begin
      cur_h_next    = tag_h;
      cur_y_next    = tag_y;
      cur_p_next    = tag_p;
      cur_e_next    = tag_e;
      cur_bank_next = tag_bank;
      cur_len_next  = tag_len;
      cur_beat_next = {LEN_W{1'b0}};
      cur_prb_next  = tag_prb;
      cur_re_next   = tag_re;
      pos_next      = tag_pos;
      cur_err_next  = 1'b0;
    end
  end

  // F, and the PRB and RE within the PRB of F, of the next prior beat
  always @* begin
    pf_next     = pf_reg;
    pf_rem_next = pf_rem_reg;
    p_prb_next  = p_prb_reg;
    p_re_next   = p_re_reg;
    if (p_land) begin
      pf_next = pf_reg + {{(RE_W - QUOT_W) {1'b0}}, stream_q0} + {{(RE_W - 1) {1'b0}}, pf_carry};
      pf_rem_next = pf_carry ? pf_rem_wrapped : pf_rem_sum[QUOT_W-1:0];
      p_prb_next  = p_prb_reg + {{(PRB_W - QP_W) {1'b0}}, stream_qp} +
          {{(PRB_W - 1) {1'b0}}, p_re_wrap};
      p_re_next = p_re_wrap ? p_re_wrapped : p_re_step[RE_PRB_W-1:0];
    end
    if (job_start) begin
      pf_next     = {RE_W{1'b0}};
      pf_rem_next = {QUOT_W{1'b0}};
      p_prb_next  = cfg_prb_first;
      p_re_next   = {RE_PRB_W{1'b0}};
    end
  end

  // Cut: the lowest RE of any error beat so far
  reg [ RE_W-1:0] cut_candidate;
  reg [PRB_W-1:0] cut_candidate_prb;

  always @* begin
    if (cur_p_reg) begin
      cut_candidate     = pf_reg;
      cut_candidate_prb = p_prb_reg;
    end else if (cur_h_reg || cur_e_reg) begin
      cut_candidate     = cur_re_reg;
      cut_candidate_prb = cur_prb_reg;
    end else begin
      cut_candidate     = y_first_re;
      cut_candidate_prb = cur_prb_reg;
    end
  end

  always @* begin
    cut_valid_next = cut_valid_reg;
    cut_re_next    = cut_re_reg;
    cut_prb_next   = cut_prb_reg;
    if (take && !flush && !is_desc && r0_err_reg &&
        (!cut_valid_reg || (cut_candidate < cut_re_reg))) begin
      cut_valid_next = 1'b1;
      cut_re_next    = cut_candidate;
      cut_prb_next   = cut_candidate_prb;
    end
    if (flush || job_start) begin
      cut_valid_next = 1'b0;
    end
  end

  // Outputs to gsic_regs and the H bank. RREADY holds off an H beat while
  // the second column is due, so the two writes never meet.
  always @* begin
    desc_valid_next = take && is_desc;
    h_wr_valid_next = h_first || (h_second_reg && !flush);
    h_second_next   = h_two;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      r0_valid_reg   <= 1'b0;
      r_beat_reg     <= {LEN_W{1'b0}};
      cur_h_reg      <= 1'b0;
      cur_y_reg      <= 1'b0;
      cur_p_reg      <= 1'b0;
      cur_e_reg      <= 1'b0;
      cur_bank_reg   <= 1'b0;
      cur_len_reg    <= {LEN_W{1'b0}};
      cur_beat_reg   <= {LEN_W{1'b0}};
      pos_reg        <= {POS_W{1'b0}};
      cur_err_reg    <= 1'b0;
      h_second_reg   <= 1'b0;
      ret_valid_reg  <= 1'b0;
      ret_h_reg      <= 1'b0;
      ret_job_reg    <= 1'b0;
      ret_bank_reg   <= 1'b0;
      ret_err_reg    <= 1'b0;
      cut_valid_reg  <= 1'b0;
      cut_re_reg     <= {RE_W{1'b0}};
      cut_prb_reg    <= {PRB_W{1'b0}};
      desc_valid_reg <= 1'b0;
      h_wr_valid_reg <= 1'b0;
      ant16_reg      <= 1'b0;
      ant32_reg      <= 1'b0;
    end else begin
      r0_valid_reg   <= r0_valid_next;
      r_beat_reg     <= r_beat_next;
      cur_h_reg      <= cur_h_next;
      cur_y_reg      <= cur_y_next;
      cur_p_reg      <= cur_p_next;
      cur_e_reg      <= cur_e_next;
      cur_bank_reg   <= cur_bank_next;
      cur_len_reg    <= cur_len_next;
      cur_beat_reg   <= cur_beat_next;
      pos_reg        <= pos_next;
      cur_err_reg    <= cur_err_next;
      h_second_reg   <= h_second_next;
      ret_valid_reg  <= retire;
      ret_h_reg      <= cur_h_reg;
      ret_job_reg    <= !is_desc;
      ret_bank_reg   <= cur_bank_reg;
      ret_err_reg    <= cur_err_reg || r0_err_reg;
      cut_valid_reg  <= cut_valid_next;
      cut_re_reg     <= cut_re_next;
      cut_prb_reg    <= cut_prb_next;
      desc_valid_reg <= desc_valid_next;
      h_wr_valid_reg <= h_wr_valid_next;
      ant16_reg      <= ant16_next;
      ant32_reg      <= ant32_next;
    end
  end

  always @(posedge clk) begin
    if (m_axi_rvalid && m_axi_rready) begin
      r0_data_reg <= m_axi_rdata;
      r0_err_reg  <= (m_axi_rresp == RESP_SLVERR) || (m_axi_rresp == RESP_DECERR);
    end
    cur_prb_reg <= cur_prb_next;
    cur_re_reg  <= cur_re_next;
    pf_reg      <= pf_next;
    pf_rem_reg  <= pf_rem_next;
    p_prb_reg   <= p_prb_next;
    p_re_reg    <= p_re_next;
    if (take && is_desc) begin
      desc_err_reg  <= r0_err_reg;
      desc_data_reg <= pos_reg[0] ? r0_data_reg[AXI_DATA_W-1:HALF_W] : r0_data_reg[HALF_W-1:0];
    end
    // The second column moves down into the low half, and the bank, segment
    // and column pair stay
    if (h_first) begin
      h_wr_bank_reg <= cur_bank_reg;
      h_wr_col_reg  <= h_col_first;
      h_wr_seg_reg  <= !ant16_reg && !ant32_reg && pos_reg[0];
      h_wr_data_reg <= r0_data_reg;
    end else if (h_second_reg) begin
      h_wr_col_reg              <= {h_wr_col_reg[LAYER_IDX_W-1:1], 1'b1};
      h_wr_data_reg[HALF_W-1:0] <= h_wr_data_reg[AXI_DATA_W-1:HALF_W];
    end
  end

  // At 16 antennas the upper half holds the second column until its write
  wire [HALF_W-1:0] h_wr_upper = h_wr_data_reg[AXI_DATA_W-1:HALF_W] & {HALF_W{!ant16_reg}};

  gsic_rd_ybuf #(
      .NUM_ANT(NUM_ANT)
  ) u_ybuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (flush || job_start),
      .stop          (flush || !run),
      .ant16         (ant16_reg),
      .ant32         (ant32_reg),
      .landing       (take && cur_y_reg),
      .wr_en         (y_write),
      .wr_data       (r0_data_reg),
      .room          (ybuf_room),
      .cut_valid_next(cut_valid_next),
      .cut_re_next   (cut_re_next),
      .y_valid       (y_valid),
      .y_cut         (y_cut),
      .y_ready       (y_ready),
      .y_data        (y_data),
      .y_pop         (y_pop)
  );

  // Prior buffer. The counts are held empty through a flush, so beats that
  // return during it are dropped.
  // Occupancy counts go to the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOT_COUNT_W-1:0] pb_reserved;
  wire [SLOT_COUNT_W-1:0] pb_held;
  /* verilator lint_on UNUSEDSIGNAL */

  gsic_rd_pbuf u_pbuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (flush || job_start),
      .stop         (flush || job_start || !run),
      .reserve      (pb_reserve),
      .reserve_beats(pb_reserve_beats),
      .wr_en        (p_write),
      .wr_data      (r0_data_reg),
      .drop         (p_land && !p_keep),
      .free_slots   (pb_free_slots),
      .reserved     (pb_reserved),
      .held         (pb_held),
      .pb_valid     (pb_valid),
      .pb_ready     (pb_ready),
      .pb_data      (pb_data)
  );

  assign desc_rsp_valid = desc_valid_reg && run;
  assign desc_rsp_err   = desc_err_reg;
  assign desc_rsp_data  = desc_data_reg;
  assign h_wr_valid     = h_wr_valid_reg && run;
  assign h_wr_bank      = h_wr_bank_reg;
  assign h_wr_col       = h_wr_col_reg;
  assign h_wr_seg       = h_wr_seg_reg;
  assign h_wr_data      = {h_wr_upper, h_wr_data_reg[HALF_W-1:0]};
  assign land_data      = r0_data_reg;
  assign est_write      = e_land && e_keep;
  assign est_drop       = e_land && !e_keep;
  assign est_first      = e_run_first;
  assign est_offset     = e_run_first ? pos_reg[EST_OFFSET_W-1:0] : {EST_OFFSET_W{1'b0}};
  assign est_re         = cur_re_reg;
  assign ret_valid      = ret_valid_reg;
  assign ret_h          = ret_h_reg;
  assign ret_job        = ret_job_reg;
  assign ret_bank       = ret_bank_reg;
  assign ret_err        = ret_err_reg;
  assign cut_valid      = cut_valid_reg;
  assign cut_re         = cut_re_reg;
  assign cut_prb        = cut_prb_reg;

endmodule
