// Selection chain of gsic_order, one stage after another in SIC mode. The
// tree picks the smallest remaining diagonal, the engine loads row k, forms
// C = conj(row k) / p_kk and the new diagonals, and downdates every other
// remaining row while the scaled Gram column goes into lane k. In MMSE mode
// the order is the identity and the chain only hands the stages over.
module gsic_order_chain #(
    parameter LANES = 16
) (
    clk,
    rst_n,
    flush,
    start,
    start_sic,
    start_layers,
    start_diag,
    layers,
    qam,
    pexp,
    phase_idle,
    cmd_want,
    cmd_word,
    cmd_critical,
    cmd_diag,
    cmd_layer,
    cmd_go,
    gram_want,
    gram_word,
    gram_target,
    gram_go,
    gram_rsp,
    gram_data,
    diag_rsp,
    rsp_row,
    qc_pending,
    qc_data,
    qc_go,
    rq_valid,
    rq_mant,
    rq_exp,
    done,
    handed,
    pi,
    cut,
    cut_valid
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD_W = 2 * COEF_W;
  localparam VEC_W = LANES * WORD_W;
  localparam LANE_SEL_W = $clog2(LANES);

  input wire clk;
  input wire rst_n;
  input wire flush;

  // Job start, when P is handed over
  input wire start;
  input wire start_sic;
  input wire [LAYER_W-1:0] start_layers;
  input wire [LANES*COEF_W-1:0] start_diag;
  input wire [LAYER_W-1:0] layers;
  input wire [DESC_QAM_W-1:0] qam;
  input wire [LANES*ENG_PEXP_W-1:0] pexp;
  input wire phase_idle;

  // Engine commands and their responses
  output reg cmd_want;
  output reg [ENG_CMD_W-1:0] cmd_word;
  output reg cmd_critical;
  output wire cmd_diag;
  output wire [LAYER_IDX_W-1:0] cmd_layer;
  input wire cmd_go;
  output wire gram_want;
  output reg [ENG_CMD_W-1:0] gram_word;
  output wire [LAYER_IDX_W-1:0] gram_target;
  input wire gram_go;
  input wire gram_rsp;
  input wire [2*GRAM_W-1:0] gram_data;
  input wire diag_rsp;
  input wire [VEC_W-1:0] rsp_row;

  // Reciprocal of the pivot
  output wire qc_pending;
  output wire [COEF_W-1:0] qc_data;
  input wire qc_go;
  input wire rq_valid;
  input wire [RECIP_OUT_W-1:0] rq_mant;
  input wire [RECIP_EXP_W-1:0] rq_exp;

  // Stages for the filter unit and the placement
  output wire done;
  output wire [LAYER_W-1:0] handed;
  output wire [LANES*LAYER_IDX_W-1:0] pi;
  output wire [LANES*LANES-1:0] cut;
  output wire [LANES-1:0] cut_valid;

  function [LANES-1:0] lanes_below;
    input [LAYER_W-1:0] bound;
    integer lane;
    begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        lanes_below[lane] = (lane < bound);
      end
    end
  endfunction

  function [LAYER_IDX_W-1:0] lowest;
    input [LANES-1:0] mask;
    integer lane;
    begin
      lowest = {LAYER_IDX_W{1'b0}};
      for (lane = LANES - 1; lane >= 0; lane = lane - 1) begin
        if (mask[lane]) begin
          lowest = lane[LAYER_IDX_W-1:0];
        end
      end
    end
  endfunction

  function [LANES-1:0] onehot;
    input [LAYER_IDX_W-1:0] index;
    begin
      onehot = {{(LANES - 1) {1'b0}}, 1'b1} << index;
    end
  endfunction

  // Selection chain
  localparam [2:0] CH_IDLE = 3'd0;
  localparam [2:0] CH_SELECT = 3'd1;
  localparam [2:0] CH_HV = 3'd2;
  localparam [2:0] CH_C = 3'd3;
  localparam [2:0] CH_DIAG = 3'd4;
  localparam [2:0] CH_DD = 3'd5;
  localparam [2:0] CH_NEXT = 3'd6;
  localparam [2:0] CH_DONE = 3'd7;

  // Per-layer and per-stage state
  reg  [     LANES*COEF_W-1:0] diag_reg;
  reg  [            LANES-1:0] remaining_reg;
  reg  [LANES*LAYER_IDX_W-1:0] pi_reg;
  reg  [      LANES*LANES-1:0] cut_reg;
  reg  [            LANES-1:0] cut_valid_reg;
  reg  [          LAYER_W-1:0] handed_reg;

  // Chain state
  reg  [                  2:0] ch_state_reg;
  reg  [          LAYER_W-1:0] ch_stage_reg;
  reg  [      LAYER_IDX_W-1:0] ch_layer_reg;
  reg  [            LANES-1:0] ch_others_reg;
  reg  [            LANES-1:0] dd_left_reg;
  reg  [            LANES-1:0] gram_left_reg;
  reg  [      RECIP_OUT_W-1:0] rq_mant_reg;
  reg  [      RECIP_EXP_W-1:0] rq_exp_reg;
  reg                          rq_valid_reg;
  reg                          qc_pending_reg;
  reg  [           COEF_W-1:0] qc_reg;
  reg                          diag_seen_reg;
  reg                          tree_ready_reg;
  reg  [      LAYER_IDX_W-1:0] tree_winner_reg;
  reg                          tree_start_reg;
  wire                         tree_done;
  wire [      LAYER_IDX_W-1:0] tree_winner;
  wire                         tree_have = tree_done || tree_ready_reg;
  wire [      LAYER_IDX_W-1:0] selected = tree_done ? tree_winner : tree_winner_reg;
  wire [           COEF_W-1:0] selected_diag = diag_reg[selected*COEF_W+:COEF_W];

  gsic_order_tree #(
      .LANES(LANES)
  ) u_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .start    (tree_start_reg),
      .remaining(remaining_reg),
      .diag     (diag_reg),
      .pexp     (pexp),
      .done     (tree_done),
      .winner   (tree_winner)
  );

  // Gram column of the stage times 1/sqrt(N), rounded to 17 fraction bits
  wire        [  QAM_W-1:0] stage_qam = qam[ch_layer_reg*QAM_W+:QAM_W];
  wire signed [GRAM_W+17:0] gc_re_product;
  wire signed [GRAM_W+17:0] gc_im_product;
  reg         [        2:0] gc_valid_reg;
  reg         [ WORD_W-1:0] gc_word_reg;

  gsic_order_csd #(
      .IN_W(GRAM_W),
      .SQRT(0)
  ) u_gc_re (
      .clk     (clk),
      .in_value(gram_data[GRAM_W-1:0]),
      .qam     (stage_qam),
      .product (gc_re_product)
  );

  gsic_order_csd #(
      .IN_W(GRAM_W),
      .SQRT(0)
  ) u_gc_im (
      .clk     (clk),
      .in_value(gram_data[2*GRAM_W-1:GRAM_W]),
      .qam     (stage_qam),
      .product (gc_im_product)
  );

  function [COEF_W-1:0] round15_sat;
    input signed [GRAM_W+17:0] value;
    reg signed [GRAM_W+17:0] rounded;
    begin
      rounded = (value + (1 <<< 14)) >>> 15;
      if (rounded > 131071) begin
        round15_sat = 18'sd131071;
      end else if (rounded < -131071) begin
        round15_sat = -18'sd131071;
      end else begin
        round15_sat = rounded[COEF_W-1:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      gc_valid_reg <= 3'b000;
    end else begin
      gc_valid_reg <= {gc_valid_reg[1:0], gram_rsp};
    end
  end

  always @(posedge clk) begin
    gc_word_reg <= {round15_sat(gc_im_product), round15_sat(gc_re_product)};
  end

  // The queue holds one stage's Gram column, and the checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  wire              gc_in_ready;
  wire [       4:0] gc_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire              gc_out_valid;
  wire [WORD_W-1:0] gc_head;
  wire              gc_pop;

  gsic_fifo #(
      .WIDTH  (WORD_W),
      .DEPTH  (16),
      .COUNT_W(5)
  ) u_gc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (gc_valid_reg[2]),
      .in_ready (gc_in_ready),
      .in_data  (gc_word_reg),
      .out_valid(gc_out_valid),
      .out_ready(gc_pop),
      .out_data (gc_head),
      .count    (gc_count)
  );

  // Chain commands, of which LDHV, C and DIAG are critical
  wire [LAYER_IDX_W-1:0] dd_target = lowest(dd_left_reg);
  assign gram_target = lowest(gram_left_reg);

  always @* begin
    cmd_word = {ENG_CMD_W{1'b0}};
    cmd_want = 1'b0;
    cmd_critical = 1'b1;
    cmd_word[ENG_OP_LSB+:ENG_OP_W] = ENG_OP_LANE;
    cmd_word[ENG_YSEL_LSB+:2] = ENG_Y_HV;
    case (ch_state_reg)
      CH_HV: begin
        cmd_want = 1'b1;
        cmd_word[ENG_OP_LSB+:ENG_OP_W] = ENG_OP_LOAD;
        cmd_word[ENG_MEM_IDX_LSB+:LAYER_IDX_W] = ch_layer_reg;
      end
      CH_C: begin
        // C[a] = conj(Q[k][a]) / Q[k][k]
        cmd_want = rq_valid_reg;
        cmd_word[ENG_YCONJ_BIT] = 1'b1;
        cmd_word[ENG_XSEL_LSB+:2] = ENG_X_IMM;
        cmd_word[ENG_IMM_LSB+:WORD_W] = {{COEF_W{1'b0}}, 1'b0, rq_mant_reg};
        cmd_word[ENG_SHIFT_LSB+:ENG_SHIFT_W] = 7'd17;
        cmd_word[ENG_DEST_LSB+:2] = ENG_DEST_SV;
        cmd_word[ENG_WMASK_LSB+:LANES] = ch_others_reg;
      end
      CH_DIAG: begin
        // the new diagonals first, so that the next selection can start
        cmd_want = 1'b1;
        cmd_word[ENG_XSEL_LSB+:2] = ENG_X_SV_LANE;
        cmd_word[ENG_SHIFT_LSB+:ENG_SHIFT_W] = {{(ENG_SHIFT_W - RECIP_EXP_W) {1'b0}}, rq_exp_reg} - 1'b1;
        cmd_word[ENG_MODE_LSB+:ENG_MODE_W] = ENG_MODE_SUB_DG;
        cmd_word[ENG_DEST_LSB+:2] = ENG_DEST_DG;
        cmd_word[ENG_WMASK_LSB+:LANES] = ch_others_reg;
        cmd_word[ENG_RSP_LSB+:2] = ENG_RSP_ROW;
      end
      CH_DD: begin
        // row a -= C[a] row k on the remaining layers, Gram column into lane k
        cmd_want = gc_out_valid;
        cmd_critical = 1'b0;
        cmd_word[ENG_MEM_IDX_LSB+:LAYER_IDX_W] = dd_target;
        cmd_word[ENG_XSEL_LSB+:2] = ENG_X_SV_AUX;
        cmd_word[ENG_AUX_IDX_LSB+:LAYER_IDX_W] = dd_target;
        cmd_word[ENG_SHIFT_LSB+:ENG_SHIFT_W] = {{(ENG_SHIFT_W - RECIP_EXP_W) {1'b0}}, rq_exp_reg} - 1'b1;
        cmd_word[ENG_MODE_LSB+:ENG_MODE_W] = ENG_MODE_SUB_MEM;
        cmd_word[ENG_DEST_LSB+:2] = ENG_DEST_MEM;
        cmd_word[ENG_DEST_IDX_LSB+:LAYER_IDX_W] = dd_target;
        cmd_word[ENG_WMASK_LSB+:LANES] = ch_others_reg | onehot(ch_layer_reg);
        cmd_word[ENG_DIAG_REAL_BIT] = 1'b1;
        cmd_word[ENG_INS_EN_BIT] = 1'b1;
        cmd_word[ENG_INS_LANE_LSB+:LAYER_IDX_W] = ch_layer_reg;
        cmd_word[ENG_INS_IMM_BIT] = 1'b1;
        cmd_word[ENG_IMM_LSB+:WORD_W] = gc_head;
      end
      default: begin
        cmd_want = 1'b0;
      end
    endcase
  end

  // Gram reads fill the slots the other commands leave

  always @* begin
    gram_word = {ENG_CMD_W{1'b0}};
    gram_word[ENG_OP_LSB+:ENG_OP_W] = ENG_OP_GRAM;
    gram_word[ENG_MEM_IDX_LSB+:LAYER_IDX_W] = gram_target;
    gram_word[ENG_AUX_IDX_LSB+:LAYER_IDX_W] = ch_layer_reg;
  end

  // Cut test on the new diagonals, 2 after < before
  reg [LANES-1:0] cut_now;
  integer cut_lane;

  always @* begin
    for (cut_lane = 0; cut_lane < LANES; cut_lane = cut_lane + 1) begin
      cut_now[cut_lane] = ch_others_reg[cut_lane] &&
          ($signed({rsp_row[cut_lane*WORD_W+:COEF_W], 1'b0}) <
           $signed({diag_reg[cut_lane*COEF_W+COEF_W-1], diag_reg[cut_lane*COEF_W+:COEF_W]}));
    end
  end

  // Diagonals and the remaining set, from the engine's answers
  integer update_lane;

  always @(posedge clk) begin
    if (start) begin
      diag_reg      <= start_diag;
      remaining_reg <= lanes_below(start_layers);
    end else if (diag_rsp) begin
      for (update_lane = 0; update_lane < LANES; update_lane = update_lane + 1) begin
        if (ch_others_reg[update_lane]) begin
          diag_reg[update_lane*COEF_W+:COEF_W] <= rsp_row[update_lane*WORD_W+:COEF_W];
        end
      end
      remaining_reg <= remaining_reg & ~onehot(ch_layer_reg);
    end
  end

  // Chain sequencing
  integer pi_lane;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      ch_state_reg   <= CH_IDLE;
      rq_valid_reg   <= 1'b0;
      qc_pending_reg <= 1'b0;
      diag_seen_reg  <= 1'b0;
      tree_ready_reg <= 1'b0;
      tree_start_reg <= 1'b0;
      handed_reg     <= {LAYER_W{1'b0}};
      cut_valid_reg  <= {LANES{1'b0}};
      gram_left_reg  <= {LANES{1'b0}};
      dd_left_reg    <= {LANES{1'b0}};
    end else begin
      tree_start_reg <= 1'b0;
      if (tree_done && (ch_state_reg != CH_SELECT)) begin
        tree_ready_reg  <= 1'b1;
        tree_winner_reg <= tree_winner;
      end
      if (rq_valid) begin
        rq_valid_reg <= 1'b1;
        rq_mant_reg  <= rq_mant;
        rq_exp_reg   <= rq_exp;
      end
      if (qc_go) begin
        qc_pending_reg <= 1'b0;
      end
      if (gram_go) begin
        gram_left_reg <= gram_left_reg & ~onehot(gram_target);
      end
      if (diag_rsp) begin
        diag_seen_reg <= 1'b1;
        cut_reg[ch_stage_reg[LAYER_IDX_W-1:0]*LANES+:LANES] <= cut_now;
        cut_valid_reg[ch_stage_reg[LANE_SEL_W-1:0]] <= 1'b1;
        if (ch_stage_reg + 1'b1 < layers) begin
          tree_start_reg <= 1'b1;
        end
      end
      case (ch_state_reg)
        CH_IDLE: begin
          if (start) begin
            ch_stage_reg  <= {LAYER_W{1'b0}};
            handed_reg    <= {LAYER_W{1'b0}};
            cut_valid_reg <= {LANES{1'b0}};
            if (start_sic) begin
              ch_state_reg   <= CH_SELECT;
              tree_start_reg <= 1'b1;
              tree_ready_reg <= 1'b0;
            end else begin
              // MMSE has the identity order and no downdates
              ch_state_reg  <= CH_DONE;
              handed_reg    <= start_layers;
              cut_valid_reg <= {LANES{1'b1}};
              cut_reg       <= {(LANES * LANES) {1'b0}};
              for (pi_lane = 0; pi_lane < LANES; pi_lane = pi_lane + 1) begin
                pi_reg[pi_lane*LAYER_IDX_W+:LAYER_IDX_W] <= pi_lane[LAYER_IDX_W-1:0];
              end
            end
          end
        end
        CH_SELECT: begin
          if (tree_have) begin
            tree_ready_reg <= 1'b0;
            ch_layer_reg <= selected;
            ch_others_reg <= remaining_reg & ~onehot(selected);
            pi_reg[ch_stage_reg[LAYER_IDX_W-1:0]*LAYER_IDX_W+:LAYER_IDX_W] <= selected;
            qc_reg <= selected_diag[COEF_W-1] ? {COEF_W{1'b0}} : selected_diag;
            qc_pending_reg <= (remaining_reg & ~onehot(selected)) != {LANES{1'b0}};
            ch_state_reg <= CH_HV;
          end
        end
        CH_HV: begin
          if (cmd_go) begin
            handed_reg    <= ch_stage_reg + 1'b1;
            gram_left_reg <= ch_others_reg;
            if (ch_others_reg == {LANES{1'b0}}) begin
              cut_reg[ch_stage_reg[LAYER_IDX_W-1:0]*LANES+:LANES] <= {LANES{1'b0}};
              cut_valid_reg[ch_stage_reg[LANE_SEL_W-1:0]] <= 1'b1;
              ch_state_reg <= CH_DONE;
            end else begin
              ch_state_reg <= CH_C;
            end
          end
        end
        CH_C: begin
          if (cmd_go) begin
            rq_valid_reg <= 1'b0;
            ch_state_reg <= CH_DIAG;
          end
        end
        CH_DIAG: begin
          if (cmd_go) begin
            diag_seen_reg <= 1'b0;
            dd_left_reg   <= ch_others_reg;
            ch_state_reg  <= CH_DD;
          end
        end
        CH_DD: begin
          if (cmd_go) begin
            dd_left_reg <= dd_left_reg & ~onehot(dd_target);
            if ((dd_left_reg & ~onehot(dd_target)) == {LANES{1'b0}}) begin
              ch_state_reg <= CH_NEXT;
            end
          end
        end
        CH_NEXT: begin
          if (diag_seen_reg || diag_rsp) begin
            ch_stage_reg <= ch_stage_reg + 1'b1;
            ch_state_reg <= CH_SELECT;
          end
        end
        CH_DONE: begin
          if (phase_idle) begin
            ch_state_reg <= CH_IDLE;
          end
        end
        default: ch_state_reg <= CH_IDLE;
      endcase
    end
  end

  assign gram_want  = (gram_left_reg != {LANES{1'b0}});
  assign gc_pop     = cmd_go && (ch_state_reg == CH_DD);
  assign cmd_diag   = (ch_state_reg == CH_DIAG);
  assign cmd_layer  = ch_layer_reg;
  assign qc_pending = qc_pending_reg;
  assign qc_data    = qc_reg;
  assign done       = (ch_state_reg == CH_DONE);
  assign handed     = handed_reg;
  assign pi         = pi_reg;
  assign cut        = cut_reg;
  assign cut_valid  = cut_valid_reg;

endmodule
