// Grenaa-SIC ordered MMSE-SIC detector: the block top.
// Registers and the descriptor queue sit in gsic_regs, all memory traffic goes
// through gsic_rd and gsic_wr on the one AXI4 master, and the compute units in
// gsic_core run the PRB pipeline under gsic_sched.
module gsic_top #(
    parameter NUM_ANT = 64,
    parameter MAX_LAYERS = 16,
    parameter AXI_ADDR_W = 40
) (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite register slave
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [11:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [11:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    // AXI4 memory master, read channels
    output wire                  m_axi_arvalid,
    input  wire                  m_axi_arready,
    output wire [           3:0] m_axi_arid,
    output wire [AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [           7:0] m_axi_arlen,
    output wire [           2:0] m_axi_arsize,
    output wire [           1:0] m_axi_arburst,
    output wire [           3:0] m_axi_arcache,
    output wire [           2:0] m_axi_arprot,
    input  wire                  m_axi_rvalid,
    output wire                  m_axi_rready,
    input  wire [           3:0] m_axi_rid,
    input  wire [        1023:0] m_axi_rdata,
    input  wire [           1:0] m_axi_rresp,
    input  wire                  m_axi_rlast,

    // AXI4 memory master, write channels
    output wire                  m_axi_awvalid,
    input  wire                  m_axi_awready,
    output wire [           3:0] m_axi_awid,
    output wire [AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [           7:0] m_axi_awlen,
    output wire [           2:0] m_axi_awsize,
    output wire [           1:0] m_axi_awburst,
    output wire [           3:0] m_axi_awcache,
    output wire [           2:0] m_axi_awprot,
    output wire                  m_axi_wvalid,
    input  wire                  m_axi_wready,
    output wire [        1023:0] m_axi_wdata,
    output wire [         127:0] m_axi_wstrb,
    output wire                  m_axi_wlast,
    input  wire                  m_axi_bvalid,
    output wire                  m_axi_bready,
    input  wire [           3:0] m_axi_bid,
    input  wire [           1:0] m_axi_bresp,

    output wire irq
);

  `include "gsic_defs.vh"

  localparam LANE_DATA_W = NUM_ANT * CPX_SAMPLE_W;
  localparam H_SEG_W = AXI_DATA_W;

  // Legal builds. An illegal set instantiates a module that does not exist,
  // because Verilator, slang and Yosys all stop on that, and a Verilog-2005
  // file has no elaboration-time $error.
  generate
    if ((NUM_ANT != 16) && (NUM_ANT != 32) && (NUM_ANT != 64)) begin : g_bad_num_ant
      gsic_error_num_ant_must_be_16_32_or_64 u_stop ();
    end
    if ((MAX_LAYERS != 4) && (MAX_LAYERS != 8) && (MAX_LAYERS != 16)) begin : g_bad_max_layers
      gsic_error_max_layers_must_be_4_8_or_16 u_stop ();
    end
  endgenerate

  // Current job configuration, stable from job_start to job_done
  wire                              job_start;
  wire                              flush;
  wire [             DESC_OP_W-1:0] cfg_op;
  wire [            ANT_CODE_W-1:0] cfg_ant;
  wire [               LAYER_W-1:0] cfg_layers;
  wire [                 PRB_W-1:0] cfg_prb_first;
  wire [                 PRB_W-1:0] cfg_prb_count;
  wire [                NSYM_W-1:0] cfg_nsym;
  wire [            DESC_QAM_W-1:0] cfg_qam;
  wire [              SIGMA2_W-1:0] cfg_sigma2;
  wire [            AXI_ADDR_W-1:0] cfg_y_addr;
  wire [         DESC_STRIDE_W-1:0] cfg_y_stride;
  wire [            AXI_ADDR_W-1:0] cfg_h_addr;
  wire [         DESC_STRIDE_W-1:0] cfg_h_stride;
  wire [            AXI_ADDR_W-1:0] cfg_llr_addr;
  wire [                      15:0] cfg_rd_lead;
  wire [            AXI_ADDR_W-1:0] cfg_prior_addr;
  wire [           PRIOR_EXP_W-1:0] cfg_prior_exp;

  // Job end
  wire                              job_done;
  wire [              STATUS_W-1:0] job_status;
  wire [                  RE_W-1:0] job_re_count;
  wire [                 PRB_W-1:0] job_fail_prb;

  // Descriptor fetch
  wire                              desc_req_valid;
  wire                              desc_req_ready;
  wire [            AXI_ADDR_W-1:0] desc_req_addr;
  wire                              desc_rsp_valid;
  wire                              desc_rsp_err;
  wire [                DESC_W-1:0] desc_rsp_data;

  // Completion write
  wire                              cpl_req_valid;
  wire                              cpl_req_ready;
  wire [            AXI_ADDR_W-1:0] cpl_req_addr;
  wire [                 CPL_W-1:0] cpl_req_data;
  wire                              cpl_rsp_valid;
  wire                              cpl_rsp_err;
  wire [                       1:0] cpl_rsp_resp;

  // Bus idle for the queue-reset drain
  wire                              rd_idle;
  wire                              wr_idle;

  // H fetch into the banks
  wire [                       1:0] h_bank_free;
  wire                              h_fill_start;
  wire                              h_fill_bank;
  wire                              h_wr_valid;
  wire                              h_wr_bank;
  wire [           LAYER_IDX_W-1:0] h_wr_col;
  wire                              h_wr_seg;
  wire [               H_SEG_W-1:0] h_wr_data;
  wire                              h_land_valid;
  wire                              h_land_bank;
  wire                              h_land_err;

  // y stream, one RE per transfer
  wire                              y_valid;
  wire                              y_cut;
  wire                              y_ready;
  wire [           LANE_DATA_W-1:0] y_data;

  // Prior beats of op SOFT
  wire                              pb_valid;
  wire                              pb_ready;
  wire [            AXI_DATA_W-1:0] pb_data;

  // Estimate beats of op SOFT and the vbar sets. The beat port of gsic_rd
  // and gsic_soft is est_*, a name the estimates to gsic_llr already hold
  // here, so its wires are est_beat_*.
  wire                              est_beat_valid;
  wire                              est_beat_ready;
  wire [            AXI_DATA_W-1:0] est_beat_data;
  wire                              est_beat_first;
  wire [          EST_OFFSET_W-1:0] est_beat_offset;
  wire [             VBAR_SETS-1:0] vbar_free;
  wire                              est_fill_start;
  wire                              est_fill_set;
  wire                              vbar_full;
  wire                              vbar_full_set;
  wire                              vbar_release;
  wire                              vbar_release_set;

  // Read error cut and read completion
  wire                              rd_cut_valid;
  wire [                  RE_W-1:0] rd_cut_re;
  wire [                 PRB_W-1:0] rd_cut_prb;
  wire                              rd_done;

  // Array operations
  wire                              arr_op_valid;
  wire                              arr_op_ready;
  wire [                       1:0] arr_op_kind;
  wire                              arr_op_bank;
  wire [           LAYER_IDX_W-1:0] arr_op_col;
  wire [           LAYER_IDX_W-1:0] arr_op_i;
  wire [           LAYER_IDX_W-1:0] arr_op_j;
  wire                              arr_op_pop;
  wire                              arr_op_par;
  wire                              arr_op_last;
  wire                              arr_gram_done;
  wire                              arr_z_re_done;
  wire [                SLOT_W-1:0] arr_z_re_slot;

  // z slot taken by the stage loop
  wire                              zf_take_valid;
  wire [                SLOT_W-1:0] zf_take_slot;

  // Inverse engine
  wire                              inv_start;
  wire                              inv_set;
  wire                              inv_done;

  // Permutation read-back
  wire                              perm_rd_set;
  wire [MAX_LAYERS*LAYER_IDX_W-1:0] perm_rd_layer;

  // Detection groups
  wire                              grp_valid;
  wire                              grp_ready;
  wire [                  SLOT_W:0] grp_count;
  wire                              grp_set;
  wire                              grp_prb_last;
  wire                              set_release;
  wire                              set_release_set;
  wire                              soft_set_release;
  wire                              soft_idle;

  // Estimates to the demapper
  wire                              est_valid;
  wire                              est_ready;
  wire [                 EST_W-1:0] est_re;
  wire [                 EST_W-1:0] est_im;
  wire [                 QAM_W-1:0] est_qam;
  wire [                SINR_W-1:0] est_sinr;
  wire                              est_zero;
  wire                              est_last;

  // LLR byte stream
  wire                              llr_valid;
  wire                              llr_ready;
  wire [   LLR_MAX_BYTES*LLR_W-1:0] llr_data;
  wire [                       3:0] llr_bytes;
  wire                              llr_re_done;
  wire                              llr_end;
  wire                              wr_done;
  wire                              wr_err;

  gsic_regs #(
      .NUM_ANT   (NUM_ANT),
      .MAX_LAYERS(MAX_LAYERS),
      .AXI_ADDR_W(AXI_ADDR_W)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq),
      .desc_req_valid(desc_req_valid),
      .desc_req_ready(desc_req_ready),
      .desc_req_addr (desc_req_addr),
      .desc_rsp_valid(desc_rsp_valid),
      .desc_rsp_err  (desc_rsp_err),
      .desc_rsp_data (desc_rsp_data),
      .job_start     (job_start),
      .flush         (flush),
      .cfg_op        (cfg_op),
      .cfg_ant       (cfg_ant),
      .cfg_layers    (cfg_layers),
      .cfg_prb_first (cfg_prb_first),
      .cfg_prb_count (cfg_prb_count),
      .cfg_nsym      (cfg_nsym),
      .cfg_qam       (cfg_qam),
      .cfg_sigma2    (cfg_sigma2),
      .cfg_y_addr    (cfg_y_addr),
      .cfg_y_stride  (cfg_y_stride),
      .cfg_h_addr    (cfg_h_addr),
      .cfg_h_stride  (cfg_h_stride),
      .cfg_llr_addr  (cfg_llr_addr),
      .cfg_rd_lead   (cfg_rd_lead),
      .cfg_prior_addr(cfg_prior_addr),
      .cfg_prior_exp (cfg_prior_exp),
      .job_done      (job_done),
      .job_status    (job_status),
      .job_re_count  (job_re_count),
      .job_fail_prb  (job_fail_prb),
      .cpl_req_valid (cpl_req_valid),
      .cpl_req_ready (cpl_req_ready),
      .cpl_req_addr  (cpl_req_addr),
      .cpl_req_data  (cpl_req_data),
      .cpl_rsp_valid (cpl_rsp_valid),
      .cpl_rsp_err   (cpl_rsp_err),
      .cpl_rsp_resp  (cpl_rsp_resp),
      .rd_idle       (rd_idle),
      .wr_idle       (wr_idle)
  );

  gsic_rd #(
      .NUM_ANT   (NUM_ANT),
      .MAX_LAYERS(MAX_LAYERS),
      .AXI_ADDR_W(AXI_ADDR_W)
  ) u_rd (
      .clk           (clk),
      .rst_n         (rst_n),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .flush         (flush),
      .rd_idle       (rd_idle),
      .desc_req_valid(desc_req_valid),
      .desc_req_ready(desc_req_ready),
      .desc_req_addr (desc_req_addr),
      .desc_rsp_valid(desc_rsp_valid),
      .desc_rsp_err  (desc_rsp_err),
      .desc_rsp_data (desc_rsp_data),
      .job_start     (job_start),
      .cfg_op        (cfg_op),
      .cfg_ant       (cfg_ant),
      .cfg_layers    (cfg_layers),
      .cfg_qam       (cfg_qam),
      .cfg_prb_first (cfg_prb_first),
      .cfg_prb_count (cfg_prb_count),
      .cfg_nsym      (cfg_nsym),
      .cfg_y_addr    (cfg_y_addr),
      .cfg_y_stride  (cfg_y_stride),
      .cfg_h_addr    (cfg_h_addr),
      .cfg_h_stride  (cfg_h_stride),
      .cfg_rd_lead   (cfg_rd_lead),
      .cfg_prior_addr(cfg_prior_addr),
      .h_bank_free   (h_bank_free),
      .h_fill_start  (h_fill_start),
      .h_fill_bank   (h_fill_bank),
      .h_wr_valid    (h_wr_valid),
      .h_wr_bank     (h_wr_bank),
      .h_wr_col      (h_wr_col),
      .h_wr_seg      (h_wr_seg),
      .h_wr_data     (h_wr_data),
      .h_land_valid  (h_land_valid),
      .h_land_bank   (h_land_bank),
      .h_land_err    (h_land_err),
      .y_valid       (y_valid),
      .y_cut         (y_cut),
      .y_ready       (y_ready),
      .y_data        (y_data),
      .pb_valid      (pb_valid),
      .pb_ready      (pb_ready),
      .pb_data       (pb_data),
      .est_valid     (est_beat_valid),
      .est_ready     (est_beat_ready),
      .est_data      (est_beat_data),
      .est_first     (est_beat_first),
      .est_offset    (est_beat_offset),
      .vbar_free     (vbar_free),
      .est_fill_start(est_fill_start),
      .est_fill_set  (est_fill_set),
      .rd_cut_valid  (rd_cut_valid),
      .rd_cut_re     (rd_cut_re),
      .rd_cut_prb    (rd_cut_prb),
      .rd_done       (rd_done)
  );

  gsic_sched #(
      .MAX_LAYERS(MAX_LAYERS)
  ) u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .job_start       (job_start),
      .cfg_op          (cfg_op),
      .cfg_layers      (cfg_layers),
      .cfg_prb_first   (cfg_prb_first),
      .cfg_prb_count   (cfg_prb_count),
      .cfg_nsym        (cfg_nsym),
      .job_done        (job_done),
      .job_status      (job_status),
      .job_re_count    (job_re_count),
      .job_fail_prb    (job_fail_prb),
      .h_bank_free     (h_bank_free),
      .h_fill_start    (h_fill_start),
      .h_fill_bank     (h_fill_bank),
      .h_land_valid    (h_land_valid),
      .h_land_bank     (h_land_bank),
      .h_land_err      (h_land_err),
      .vbar_free       (vbar_free),
      .est_fill_start  (est_fill_start),
      .est_fill_set    (est_fill_set),
      .vbar_full       (vbar_full),
      .vbar_full_set   (vbar_full_set),
      .vbar_release    (vbar_release),
      .vbar_release_set(vbar_release_set),
      .rd_cut_valid    (rd_cut_valid),
      .rd_cut_re       (rd_cut_re),
      .rd_cut_prb      (rd_cut_prb),
      .rd_done         (rd_done),
      .arr_op_valid    (arr_op_valid),
      .arr_op_ready    (arr_op_ready),
      .arr_op_kind     (arr_op_kind),
      .arr_op_bank     (arr_op_bank),
      .arr_op_col      (arr_op_col),
      .arr_op_i        (arr_op_i),
      .arr_op_j        (arr_op_j),
      .arr_op_pop      (arr_op_pop),
      .arr_op_par      (arr_op_par),
      .arr_op_last     (arr_op_last),
      .arr_gram_done   (arr_gram_done),
      .arr_z_re_done   (arr_z_re_done),
      .arr_z_re_slot   (arr_z_re_slot),
      .perm_rd_set     (perm_rd_set),
      .perm_rd_layer   (perm_rd_layer),
      .inv_start       (inv_start),
      .inv_set         (inv_set),
      .inv_done        (inv_done),
      .zf_take_valid   (zf_take_valid),
      .zf_take_slot    (zf_take_slot),
      .grp_valid       (grp_valid),
      .grp_ready       (grp_ready),
      .grp_count       (grp_count),
      .grp_set         (grp_set),
      .grp_prb_last    (grp_prb_last),
      .set_release     (set_release),
      .set_release_set (set_release_set),
      .soft_set_release(soft_set_release),
      .soft_idle       (soft_idle),
      .llr_re_done     (llr_re_done),
      .llr_end         (llr_end),
      .wr_done         (wr_done),
      .wr_err          (wr_err)
  );

  gsic_core #(
      .NUM_ANT   (NUM_ANT),
      .MAX_LAYERS(MAX_LAYERS)
  ) u_core (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .job_start       (job_start),
      .cfg_op          (cfg_op),
      .cfg_ant         (cfg_ant),
      .cfg_layers      (cfg_layers),
      .cfg_qam         (cfg_qam),
      .cfg_sigma2      (cfg_sigma2),
      .cfg_nsym        (cfg_nsym),
      .cfg_prb_count   (cfg_prb_count),
      .cfg_prior_exp   (cfg_prior_exp),
      .h_wr_valid      (h_wr_valid),
      .h_wr_bank       (h_wr_bank),
      .h_wr_col        (h_wr_col),
      .h_wr_seg        (h_wr_seg),
      .h_wr_data       (h_wr_data),
      .y_valid         (y_valid),
      .y_cut           (y_cut),
      .y_ready         (y_ready),
      .y_data          (y_data),
      .pb_valid        (pb_valid),
      .pb_ready        (pb_ready),
      .pb_data         (pb_data),
      .est_beat_valid  (est_beat_valid),
      .est_beat_ready  (est_beat_ready),
      .est_beat_data   (est_beat_data),
      .est_beat_first  (est_beat_first),
      .est_beat_offset (est_beat_offset),
      .rd_cut_valid    (rd_cut_valid),
      .rd_cut_re       (rd_cut_re),
      .arr_op_valid    (arr_op_valid),
      .arr_op_ready    (arr_op_ready),
      .arr_op_kind     (arr_op_kind),
      .arr_op_bank     (arr_op_bank),
      .arr_op_col      (arr_op_col),
      .arr_op_i        (arr_op_i),
      .arr_op_j        (arr_op_j),
      .arr_op_pop      (arr_op_pop),
      .arr_op_par      (arr_op_par),
      .arr_op_last     (arr_op_last),
      .arr_gram_done   (arr_gram_done),
      .arr_z_re_done   (arr_z_re_done),
      .arr_z_re_slot   (arr_z_re_slot),
      .zf_take_valid   (zf_take_valid),
      .zf_take_slot    (zf_take_slot),
      .perm_rd_set     (perm_rd_set),
      .perm_rd_layer   (perm_rd_layer),
      .inv_start       (inv_start),
      .inv_set         (inv_set),
      .inv_done        (inv_done),
      .grp_valid       (grp_valid),
      .grp_ready       (grp_ready),
      .grp_count       (grp_count),
      .grp_set         (grp_set),
      .grp_prb_last    (grp_prb_last),
      .set_release     (set_release),
      .set_release_set (set_release_set),
      .soft_set_release(soft_set_release),
      .soft_idle       (soft_idle),
      .vbar_full       (vbar_full),
      .vbar_full_set   (vbar_full_set),
      .vbar_release    (vbar_release),
      .vbar_release_set(vbar_release_set),
      .est_valid       (est_valid),
      .est_ready       (est_ready),
      .est_re          (est_re),
      .est_im          (est_im),
      .est_qam         (est_qam),
      .est_sinr        (est_sinr),
      .est_zero        (est_zero),
      .est_last        (est_last)
  );

  gsic_llr u_llr (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .est_valid  (est_valid),
      .est_ready  (est_ready),
      .est_re     (est_re),
      .est_im     (est_im),
      .est_qam    (est_qam),
      .est_sinr   (est_sinr),
      .est_zero   (est_zero),
      .est_last   (est_last),
      .llr_valid  (llr_valid),
      .llr_ready  (llr_ready),
      .llr_data   (llr_data),
      .llr_bytes  (llr_bytes),
      .llr_re_done(llr_re_done)
  );

  gsic_wr #(
      .AXI_ADDR_W(AXI_ADDR_W)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .flush        (flush),
      .wr_idle      (wr_idle),
      .job_start    (job_start),
      .cfg_llr_addr (cfg_llr_addr),
      .llr_valid    (llr_valid),
      .llr_ready    (llr_ready),
      .llr_data     (llr_data),
      .llr_bytes    (llr_bytes),
      .llr_end      (llr_end),
      .wr_done      (wr_done),
      .wr_err       (wr_err),
      .cpl_req_valid(cpl_req_valid),
      .cpl_req_ready(cpl_req_ready),
      .cpl_req_addr (cpl_req_addr),
      .cpl_req_data (cpl_req_data),
      .cpl_rsp_valid(cpl_rsp_valid),
      .cpl_rsp_err  (cpl_rsp_err),
      .cpl_rsp_resp (cpl_rsp_resp)
  );

endmodule
