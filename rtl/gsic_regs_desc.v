// Prefetched descriptor slot with its validation.
// A fetched descriptor is captured in one cycle and checked against every
// rule in the next, and the slot then holds the fields with their verdict
// until the queue starts it as a job. A fetch error yields ERR_FETCH with tag
// 0, and any broken rule yields ERR_DESC.
module gsic_regs_desc #(
    parameter NUM_ANT = 64,
    parameter MAX_LAYERS = 16,
    parameter AXI_ADDR_W = 40
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire         desc_rsp_valid,
    input wire         desc_rsp_err,
    input wire [511:0] desc_rsp_data,

    input  wire slot_take,
    output wire slot_empty,
    output wire slot_checking,
    output wire slot_valid,

    output wire [           3:0] slot_status,
    output wire [           3:0] slot_op,
    output wire [           1:0] slot_ant,
    output wire [           4:0] slot_layers,
    output wire [           3:0] slot_nsym,
    output wire [           8:0] slot_prb_first,
    output wire [           8:0] slot_prb_count,
    output wire [          31:0] slot_qam,
    output wire [          31:0] slot_sigma2,
    output wire [AXI_ADDR_W-1:0] slot_y_addr,
    output wire [          31:0] slot_y_stride,
    output wire [AXI_ADDR_W-1:0] slot_h_addr,
    output wire [          31:0] slot_h_stride,
    output wire [AXI_ADDR_W-1:0] slot_llr_addr,
    output wire [          31:0] slot_tag,
    output wire [AXI_ADDR_W-1:0] slot_prior_addr,
    output wire [           2:0] slot_prior_exp
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ADDR_HIGH_W = DESC_ADDR_FIELD_W - AXI_ADDR_W;
  localparam PRB_SUM_W = PRB_W + 1;
  localparam [PRB_SUM_W-1:0] PRB_LIMIT = MAX_PRB;
  localparam QAM_CODES = DESC_QAM_W / QAM_W;
  localparam [DESC_ANT_W-1:0] ANT_LIMIT = NUM_ANT[DESC_ANT_W-1:0];
  localparam [DESC_LAYERS_W-1:0] LAYER_LIMIT = MAX_LAYERS[DESC_LAYERS_W-1:0];

  // Slot states
  localparam [1:0] SLOT_EMPTY = 2'd0;
  localparam [1:0] SLOT_CHECK = 2'd1;
  localparam [1:0] SLOT_READY = 2'd2;

  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg [STATUS_W-1:0] status_reg;
  reg [STATUS_W-1:0] status_next;

  // Captured fields
  reg fetch_err_reg;
  reg reserved_nz_reg;
  reg [DESC_OP_W-1:0] op_reg;
  reg [DESC_ANT_W-1:0] ant_reg;
  reg [DESC_LAYERS_W-1:0] layers_reg;
  reg [DESC_NSYM_W-1:0] nsym_reg;
  reg [PRB_W-1:0] prb_first_reg;
  reg [PRB_W-1:0] prb_count_reg;
  reg [DESC_QAM_W-1:0] qam_reg;
  reg [DESC_SIGMA2_W-1:0] sigma2_reg;
  reg [AXI_ADDR_W-1:0] y_addr_reg;
  reg [DESC_STRIDE_W-1:0] y_stride_reg;
  reg [AXI_ADDR_W-1:0] h_addr_reg;
  reg [DESC_STRIDE_W-1:0] h_stride_reg;
  reg [AXI_ADDR_W-1:0] llr_addr_reg;
  reg [TAG_W-1:0] tag_reg;
  reg [AXI_ADDR_W-1:0] prior_addr_reg;
  reg [DESC_PRIOR_EXP_W-1:0] prior_exp_reg;
  reg addr_high_nz_reg;

  wire capture = desc_rsp_valid && !flush && (state_reg == SLOT_EMPTY);

  // Fields of the incoming image
  wire [DESC_OP_W-1:0] in_op = desc_rsp_data[DESC_OP_LSB+:DESC_OP_W];
  wire [DESC_ADDR_FIELD_W-1:0] in_y = desc_rsp_data[DESC_Y_LSB+:DESC_ADDR_FIELD_W];
  wire [DESC_ADDR_FIELD_W-1:0] in_h = desc_rsp_data[DESC_H_LSB+:DESC_ADDR_FIELD_W];
  wire [DESC_ADDR_FIELD_W-1:0] in_llr = desc_rsp_data[DESC_LLR_LSB+:DESC_ADDR_FIELD_W];
  wire [DESC_ADDR_FIELD_W-1:0] in_prior = desc_rsp_data[DESC_PRIOR_LSB+:DESC_ADDR_FIELD_W];
  wire in_reserved_nz = (desc_rsp_data[DESC_RSV0_LSB+:DESC_RSV0_W] != {DESC_RSV0_W{1'b0}}) ||
      (desc_rsp_data[DESC_RSV1_LSB+:DESC_RSV1_W] != {DESC_RSV1_W{1'b0}}) ||
      (desc_rsp_data[DESC_RSV2_LSB+:DESC_RSV2_W] != {DESC_RSV2_W{1'b0}}) ||
      (desc_rsp_data[DESC_RSV4_LSB+:DESC_RSV4_W] != {DESC_RSV4_W{1'b0}});
  // High prior bits are refused in every op, as prior_range in SOFT and as
  // an unused field in SIC and MMSE, so they join the other address checks.
  wire in_addr_high_nz = (in_y[DESC_ADDR_FIELD_W-1:AXI_ADDR_W] != {ADDR_HIGH_W{1'b0}}) ||
      (in_h[DESC_ADDR_FIELD_W-1:AXI_ADDR_W] != {ADDR_HIGH_W{1'b0}}) ||
      (in_llr[DESC_ADDR_FIELD_W-1:AXI_ADDR_W] != {ADDR_HIGH_W{1'b0}}) ||
      (in_prior[DESC_ADDR_FIELD_W-1:AXI_ADDR_W] != {ADDR_HIGH_W{1'b0}});

  // Rule checks on the captured fields
  wire [PRB_SUM_W-1:0] prb_end = {1'b0, prb_first_reg} + {1'b0, prb_count_reg};
  wire op_soft = (op_reg == OP_SOFT);
  wire bad_op = (op_reg != OP_SIC) && (op_reg != OP_MMSE) && !op_soft;
  // A reduced build also refuses an ant or layers above its own size
  wire bad_ant = ((ant_reg != 8'd16) && (ant_reg != 8'd32) && (ant_reg != 8'd64)) ||
      (ant_reg > ANT_LIMIT);
  wire bad_layers = (layers_reg == {DESC_LAYERS_W{1'b0}}) || (layers_reg > LAYER_LIMIT);
  wire bad_nsym = (nsym_reg == {DESC_NSYM_W{1'b0}}) || (nsym_reg > MAX_NSYM);
  wire bad_prb = (prb_count_reg == {PRB_W{1'b0}}) || (prb_end > PRB_LIMIT);
  wire bad_sigma2 = (sigma2_reg == {DESC_SIGMA2_W{1'b0}});
  wire bad_align = (y_addr_reg[ADDR_ALIGN_SHIFT-1:0] != {ADDR_ALIGN_SHIFT{1'b0}}) ||
      (h_addr_reg[ADDR_ALIGN_SHIFT-1:0] != {ADDR_ALIGN_SHIFT{1'b0}}) ||
      (llr_addr_reg[ADDR_ALIGN_SHIFT-1:0] != {ADDR_ALIGN_SHIFT{1'b0}}) ||
      (y_stride_reg[ADDR_ALIGN_SHIFT-1:0] != {ADDR_ALIGN_SHIFT{1'b0}}) ||
      (h_stride_reg[ADDR_ALIGN_SHIFT-1:0] != {ADDR_ALIGN_SHIFT{1'b0}});

  // Prior fields: a nonzero aligned prior in SOFT, both fields zero otherwise
  wire prior_zero = (prior_addr_reg == {AXI_ADDR_W{1'b0}});
  wire bad_prior = op_soft ? (prior_zero ||
      (prior_addr_reg[ADDR_ALIGN_SHIFT-1:0] != {ADDR_ALIGN_SHIFT{1'b0}})) :
      (!prior_zero || (prior_exp_reg != {DESC_PRIOR_EXP_W{1'b0}}));

  // Codes of unused layers must be zero
  reg bad_qam;
  integer layer;
  always @* begin
    bad_qam = 1'b0;
    for (layer = 0; layer < QAM_CODES; layer = layer + 1) begin
      if ((layer >= layers_reg) && (qam_reg[layer*QAM_W+:QAM_W] != QAM_QPSK)) begin
        bad_qam = 1'b1;
      end
    end
  end

  wire rule_broken = reserved_nz_reg || addr_high_nz_reg || bad_op || bad_ant || bad_layers ||
      bad_nsym || bad_prb || bad_sigma2 || bad_align || bad_qam || bad_prior;

  always @* begin
    state_next  = state_reg;
    status_next = status_reg;
    case (state_reg)
      SLOT_EMPTY: begin
        if (capture) begin
          state_next = SLOT_CHECK;
        end
      end
      SLOT_CHECK: begin
        state_next = SLOT_READY;
        if (fetch_err_reg) begin
          status_next = ST_ERR_FETCH;
        end else if (rule_broken) begin
          status_next = ST_ERR_DESC;
        end else begin
          status_next = ST_OK;
        end
      end
      default: begin
        if (slot_take) begin
          state_next = SLOT_EMPTY;
        end
      end
    endcase
    if (flush) begin
      state_next = SLOT_EMPTY;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg  <= SLOT_EMPTY;
      status_reg <= ST_OK;
    end else begin
      state_reg  <= state_next;
      status_reg <= status_next;
    end
  end

  // Datapath capture, with the tag of a failed fetch read as zero
  always @(posedge clk) begin
    if (capture) begin
      fetch_err_reg    <= desc_rsp_err;
      reserved_nz_reg  <= in_reserved_nz;
      addr_high_nz_reg <= in_addr_high_nz;
      op_reg           <= in_op;
      ant_reg          <= desc_rsp_data[DESC_ANT_LSB+:DESC_ANT_W];
      layers_reg       <= desc_rsp_data[DESC_LAYERS_LSB+:DESC_LAYERS_W];
      nsym_reg         <= desc_rsp_data[DESC_NSYM_LSB+:DESC_NSYM_W];
      prb_first_reg    <= desc_rsp_data[DESC_PRB_FIRST_LSB+:PRB_W];
      prb_count_reg    <= desc_rsp_data[DESC_PRB_COUNT_LSB+:PRB_W];
      qam_reg          <= desc_rsp_data[DESC_QAM_LSB+:DESC_QAM_W];
      sigma2_reg       <= desc_rsp_data[DESC_SIGMA2_LSB+:DESC_SIGMA2_W];
      y_addr_reg       <= in_y[AXI_ADDR_W-1:0];
      y_stride_reg     <= desc_rsp_data[DESC_Y_STRIDE_LSB+:DESC_STRIDE_W];
      h_addr_reg       <= in_h[AXI_ADDR_W-1:0];
      h_stride_reg     <= desc_rsp_data[DESC_H_STRIDE_LSB+:DESC_STRIDE_W];
      llr_addr_reg     <= in_llr[AXI_ADDR_W-1:0];
      tag_reg          <= desc_rsp_err ? {TAG_W{1'b0}} : desc_rsp_data[DESC_TAG_LSB+:TAG_W];
      prior_addr_reg   <= in_prior[AXI_ADDR_W-1:0];
      prior_exp_reg    <= desc_rsp_data[DESC_PRIOR_EXP_LSB+:DESC_PRIOR_EXP_W];
    end
  end

  // Antenna count code
  reg [ANT_CODE_W-1:0] ant_code;
  always @* begin
    case (ant_reg)
      8'd16:   ant_code = ANT_16;
      8'd32:   ant_code = ANT_32;
      default: ant_code = ANT_64;
    endcase
  end

  assign slot_empty      = (state_reg == SLOT_EMPTY);
  assign slot_checking   = (state_reg == SLOT_CHECK);
  assign slot_valid      = (state_reg == SLOT_READY);
  assign slot_status     = status_reg;
  assign slot_op         = op_reg;
  assign slot_ant        = ant_code;
  assign slot_layers     = layers_reg[LAYER_W-1:0];
  assign slot_nsym       = nsym_reg[NSYM_W-1:0];
  assign slot_prb_first  = prb_first_reg;
  assign slot_prb_count  = prb_count_reg;
  assign slot_qam        = qam_reg;
  assign slot_sigma2     = sigma2_reg;
  assign slot_y_addr     = y_addr_reg;
  assign slot_y_stride   = y_stride_reg;
  assign slot_h_addr     = h_addr_reg;
  assign slot_h_stride   = h_stride_reg;
  assign slot_llr_addr   = llr_addr_reg;
  assign slot_tag        = tag_reg;
  assign slot_prior_addr = prior_addr_reg;
  assign slot_prior_exp  = prior_exp_reg;

endmodule
