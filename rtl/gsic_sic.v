// Interleaved detection of up to 16 REs of one PRB. A group runs stage by
// stage, and in each 16-cycle pass every RE of the group does one stage, so
// the loop does one RE-stage per cycle and the next pass can start as soon as
// the last one ends. The fetch side keeps the coefficients of the next two
// passes ready, and the reorder buffer hands the estimates to gsic_llr in layer
// order, with the modulation and SINR of each layer beside them. In SOFT that
// SINR is the group's scale from gsic_soft, taken through the scale port.
module gsic_sic #(
    parameter MAX_LAYERS = 16
) (
    clk,
    rst_n,
    flush,
    cfg_op,
    cfg_layers,
    grp_valid,
    grp_ready,
    grp_count,
    grp_set,
    grp_prb_last,
    zf_rd_en,
    zf_rd_slot,
    zf_rd_data,
    zf_take_valid,
    zf_take_slot,
    coef_rd_en,
    coef_rd_set,
    coef_rd_row,
    coef_rd_data,
    stage_rd_set,
    stage_rd_layer,
    stage_rd_qam,
    stage_rd_sinr,
    stage_rd_zero,
    stage_rd_shift,
    stage_rd_isnr,
    sc_valid,
    sc_ready,
    sc_layer,
    sc_sinr,
    set_release,
    set_release_set,
    est_valid,
    est_ready,
    est_re,
    est_im,
    est_qam,
    est_sinr,
    est_zero,
    est_last
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ZF_VEC_W = MAX_LAYERS * ZF_W;
  localparam COEF_ROW_W = MAX_LAYERS * 2 * COEF_W;
  localparam CPX_EST_W = 2 * EST_W;
  localparam [SLOT_W-1:0] LAST_SLOT = {SLOT_W{1'b1}};

  // The column select and the filter sum work on groups of four lanes, and
  // the reorder addresses take the layer as a whole number of bits
  generate
    if ((MAX_LAYERS != 4) && (MAX_LAYERS != 8) && (MAX_LAYERS != 16)) begin : g_bad_max_layers
      gsic_error_max_layers_must_be_4_8_or_16 u_stop ();
    end
  endgenerate

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire [DESC_OP_W-1:0] cfg_op;
  input wire [LAYER_W-1:0] cfg_layers;

  input wire grp_valid;
  output wire grp_ready;
  input wire [SLOT_W:0] grp_count;
  input wire grp_set;
  input wire grp_prb_last;

  output wire zf_rd_en;
  output wire [SLOT_W-1:0] zf_rd_slot;
  input wire [ZF_VEC_W-1:0] zf_rd_data;
  output wire zf_take_valid;
  output wire [SLOT_W-1:0] zf_take_slot;

  output wire coef_rd_en;
  output wire coef_rd_set;
  output wire [LAYER_IDX_W-1:0] coef_rd_row;
  input wire [COEF_ROW_W-1:0] coef_rd_data;

  output wire stage_rd_set;
  input wire [MAX_LAYERS*LAYER_IDX_W-1:0] stage_rd_layer;
  input wire [MAX_LAYERS*QAM_W-1:0] stage_rd_qam;
  input wire [MAX_LAYERS*SINR_W-1:0] stage_rd_sinr;
  input wire [MAX_LAYERS-1:0] stage_rd_zero;
  input wire [MAX_LAYERS*EST_SHIFT_W-1:0] stage_rd_shift;
  input wire [MAX_LAYERS*ISNR_W-1:0] stage_rd_isnr;

  input wire sc_valid;
  output wire sc_ready;
  input wire [LAYER_IDX_W-1:0] sc_layer;
  input wire [SINR_W-1:0] sc_sinr;

  output wire set_release;
  output wire set_release_set;

  output wire est_valid;
  input wire est_ready;
  output wire [EST_W-1:0] est_re;
  output wire [EST_W-1:0] est_im;
  output wire [QAM_W-1:0] est_qam;
  output wire [SINR_W-1:0] est_sinr;
  output wire est_zero;
  output wire est_last;

  wire cfg_sic = (cfg_op == OP_SIC);
  wire cfg_soft = (cfg_op == OP_SOFT);
  wire [LAYER_IDX_W-1:0] last_stage = cfg_layers[LAYER_IDX_W-1:0] - 1'b1;

  // Fetch queue head
  wire head_launch_ok;
  wire [LAYER_IDX_W-1:0] head_stage;
  wire [SLOT_W:0] head_count;
  wire [LAYER_IDX_W-1:0] head_layer;
  wire [QAM_W-1:0] head_qam;
  wire [SINR_W-1:0] head_sinr;
  wire head_zero;
  wire [EST_SHIFT_W-1:0] head_shift;
  wire [ISNR_W-1:0] head_isnr;
  wire [COEF_ROW_W-1:0] head_frow;
  wire [COEF_ROW_W-1:0] gcol_data;
  wire frow_pop;
  wire gcol_pop;

  // Pass sequencer
  reg run_reg;
  reg [SLOT_W-1:0] slot_reg;
  reg [LAYER_IDX_W-1:0] stage_reg;
  reg [SLOT_W:0] count_reg;
  reg [LAYER_IDX_W-1:0] layer_reg;
  reg [QAM_W-1:0] qam_reg;
  reg zero_reg;
  reg [EST_SHIFT_W-1:0] shift_reg;
  reg [ISNR_W-1:0] isnr_reg;
  reg half_reg;
  reg pass0_reg;
  reg last_reg;
  reg next_half_reg;

  wire [1:0] half_busy;

  wire end_pass = run_reg && (slot_reg == LAST_SLOT);
  wire boundary = !run_reg || (end_pass && last_reg);
  wire next_pass = end_pass && !last_reg;
  wire launch_half = next_half_reg;
  wire launch = boundary && head_launch_ok && !half_busy[launch_half] && !flush;
  wire load = next_pass || launch;
  wire load_half = launch ? launch_half : half_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      run_reg       <= 1'b0;
      slot_reg      <= {SLOT_W{1'b0}};
      next_half_reg <= 1'b0;
    end else begin
      if (load) begin
        run_reg  <= 1'b1;
        slot_reg <= {SLOT_W{1'b0}};
      end else if (end_pass) begin
        run_reg <= 1'b0;
      end else if (run_reg) begin
        slot_reg <= slot_reg + 1'b1;
      end
      if (launch) begin
        next_half_reg <= !next_half_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      stage_reg <= head_stage;
      layer_reg <= head_layer;
      qam_reg   <= head_qam;
      zero_reg  <= head_zero;
      shift_reg <= head_shift;
      isnr_reg  <= head_isnr;
      half_reg  <= load_half;
      pass0_reg <= (head_stage == {LAYER_IDX_W{1'b0}});
      last_reg  <= (head_stage == last_stage);
    end
    if (launch) begin
      count_reg <= head_count;
    end
  end

  // One RE-stage per cycle, with bubbles in the slots past the group's count
  wire iss_valid = run_reg && ({1'b0, slot_reg} < count_reg);
  wire iss_first = run_reg && (slot_reg == {SLOT_W{1'b0}});

  assign zf_rd_en   = iss_valid && pass0_reg;
  assign zf_rd_slot = slot_reg;

  gsic_sic_fetch #(
      .MAX_LAYERS(MAX_LAYERS)
  ) u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .cfg_sic        (cfg_sic),
      .cfg_layers     (cfg_layers),
      .grp_valid      (grp_valid),
      .grp_ready      (grp_ready),
      .grp_count      (grp_count),
      .grp_set        (grp_set),
      .grp_prb_last   (grp_prb_last),
      .coef_rd_en     (coef_rd_en),
      .coef_rd_set    (coef_rd_set),
      .coef_rd_row    (coef_rd_row),
      .coef_rd_data   (coef_rd_data),
      .stage_rd_set   (stage_rd_set),
      .stage_rd_layer (stage_rd_layer),
      .stage_rd_qam   (stage_rd_qam),
      .stage_rd_sinr  (stage_rd_sinr),
      .stage_rd_zero  (stage_rd_zero),
      .stage_rd_shift (stage_rd_shift),
      .stage_rd_isnr  (stage_rd_isnr),
      .set_release    (set_release),
      .set_release_set(set_release_set),
      .head_launch_ok (head_launch_ok),
      .head_stage     (head_stage),
      .head_count     (head_count),
      .head_layer     (head_layer),
      .head_qam       (head_qam),
      .head_sinr      (head_sinr),
      .head_zero      (head_zero),
      .head_shift     (head_shift),
      .head_isnr      (head_isnr),
      .head_frow      (head_frow),
      .gcol_data      (gcol_data),
      .frow_pop       (frow_pop),
      .gcol_pop       (gcol_pop)
  );

  wire est_wr_en;
  wire est_wr_half;
  wire [SLOT_W-1:0] est_wr_slot;
  wire [LAYER_IDX_W-1:0] est_wr_layer;
  wire est_wr_last;
  wire [CPX_EST_W-1:0] est_wr_data;

  gsic_sic_loop #(
      .MAX_LAYERS(MAX_LAYERS)
  ) u_loop (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .cfg_sic      (cfg_sic),
      .cfg_soft     (cfg_soft),
      .cfg_layers   (cfg_layers),
      .iss_valid    (iss_valid),
      .iss_first    (iss_first),
      .iss_slot     (slot_reg),
      .iss_stage    (stage_reg),
      .iss_pass0    (pass0_reg),
      .iss_last     (last_reg),
      .iss_layer    (layer_reg),
      .iss_qam      (qam_reg),
      .iss_zero     (zero_reg),
      .iss_shift    (shift_reg),
      .iss_isnr     (isnr_reg),
      .iss_half     (half_reg),
      .zf_rd_data   (zf_rd_data),
      .zf_take_valid(zf_take_valid),
      .zf_take_slot (zf_take_slot),
      .head_frow    (head_frow),
      .frow_pop     (frow_pop),
      .gcol_data    (gcol_data),
      .gcol_pop     (gcol_pop),
      .est_wr_en    (est_wr_en),
      .est_wr_half  (est_wr_half),
      .est_wr_slot  (est_wr_slot),
      .est_wr_layer (est_wr_layer),
      .est_wr_last  (est_wr_last),
      .est_wr_data  (est_wr_data)
  );

  gsic_sic_reorder #(
      .MAX_LAYERS(MAX_LAYERS)
  ) u_reorder (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .cfg_soft     (cfg_soft),
      .last_layer   (last_stage),
      .launch_valid (launch),
      .launch_half  (launch_half),
      .launch_count (head_count),
      .half_busy    (half_busy),
      .bank_wr_en   (load),
      .bank_wr_half (load_half),
      .bank_wr_layer(head_layer),
      .bank_wr_qam  (head_qam),
      .bank_wr_sinr (head_sinr),
      .bank_wr_zero (head_zero),
      .sc_valid     (sc_valid),
      .sc_ready     (sc_ready),
      .sc_layer     (sc_layer),
      .sc_sinr      (sc_sinr),
      .est_wr_en    (est_wr_en),
      .est_wr_half  (est_wr_half),
      .est_wr_slot  (est_wr_slot),
      .est_wr_layer (est_wr_layer),
      .est_wr_last  (est_wr_last),
      .est_wr_data  (est_wr_data),
      .est_valid    (est_valid),
      .est_ready    (est_ready),
      .est_re       (est_re),
      .est_im       (est_im),
      .est_qam      (est_qam),
      .est_sinr     (est_sinr),
      .est_zero     (est_zero),
      .est_last     (est_last)
  );

endmodule
