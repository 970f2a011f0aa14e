// Shared Newton-Raphson reciprocal with a round-robin arbiter in front.
// The input is normalized to an 18-bit mantissa in [0.5, 1), seeded from a
// 32-entry table and refined by two iterations y <- y (2 - m y), one product
// per pipeline stage. One request is accepted per cycle, and the answer
// comes back 11 cycles later on the shared bus, flagged by its user's valid.
module gsic_recip #(
    parameter USERS = 2
) (
    clk,
    rst_n,
    flush,
    req_valid,
    req_ready,
    req_data,
    rsp_valid,
    rsp_data,
    rsp_exp,
    rsp_sat
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire [USERS-1:0] req_valid;
  output wire [USERS-1:0] req_ready;
  input wire [USERS*RECIP_IN_W-1:0] req_data;
  output wire [USERS-1:0] rsp_valid;
  output wire [RECIP_OUT_W-1:0] rsp_data;
  output wire [RECIP_EXP_W-1:0] rsp_exp;
  output wire rsp_sat;

  localparam USER_W = (USERS > 1) ? $clog2(USERS) : 1;
  localparam [USER_W-1:0] USER_LAST = USERS[USER_W-1:0] - 1'b1;
  localparam NORM_W = RECIP_NORM_W;
  localparam SEED_W = RECIP_SEED_W;
  localparam P1_W = NORM_W + SEED_W;
  localparam T1_W = 17;
  localparam P2_W = SEED_W + T1_W;
  localparam Y1_W = 18;
  localparam P3_W = NORM_W + Y1_W;
  localparam T2_W = 18;
  localparam P4_W = Y1_W + T2_W;
  localparam [RECIP_OUT_W-1:0] R_MIN = 17'd65536;
  localparam [RECIP_OUT_W-1:0] R_MAX = 17'd131071;

  // Seed table, SEED[i] = floor(65536 / (65 + 2 i) + 1/2)
  function [SEED_W-1:0] seed;
    input [RECIP_SEED_IDX_W-1:0] index;
    begin
      case (index)
        5'd0: seed = 10'd1008;
        5'd1: seed = 10'd978;
        5'd2: seed = 10'd950;
        5'd3: seed = 10'd923;
        5'd4: seed = 10'd898;
        5'd5: seed = 10'd874;
        5'd6: seed = 10'd851;
        5'd7: seed = 10'd830;
        5'd8: seed = 10'd809;
        5'd9: seed = 10'd790;
        5'd10: seed = 10'd771;
        5'd11: seed = 10'd753;
        5'd12: seed = 10'd736;
        5'd13: seed = 10'd720;
        5'd14: seed = 10'd705;
        5'd15: seed = 10'd690;
        5'd16: seed = 10'd676;
        5'd17: seed = 10'd662;
        5'd18: seed = 10'd649;
        5'd19: seed = 10'd636;
        5'd20: seed = 10'd624;
        5'd21: seed = 10'd612;
        5'd22: seed = 10'd601;
        5'd23: seed = 10'd590;
        5'd24: seed = 10'd580;
        5'd25: seed = 10'd570;
        5'd26: seed = 10'd560;
        5'd27: seed = 10'd551;
        5'd28: seed = 10'd542;
        5'd29: seed = 10'd533;
        5'd30: seed = 10'd524;
        default: seed = 10'd516;
      endcase
    end
  endfunction

  function [RECIP_EXP_W-1:0] bit_length;
    input [RECIP_IN_W-1:0] value;
    integer i;
    begin
      bit_length = {RECIP_EXP_W{1'b0}};
      for (i = 0; i < RECIP_IN_W; i = i + 1) begin
        if (value[i]) begin
          bit_length = i[RECIP_EXP_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  // Round-robin grant
  reg     [USER_W-1:0] priority_reg;
  reg     [USER_W-1:0] grant_user;
  reg                  grant_any;
  reg     [ USERS-1:0] grant_onehot;
  integer              user_offset;
  integer              user_index;

  always @* begin
    grant_any    = 1'b0;
    grant_user   = {USER_W{1'b0}};
    grant_onehot = {USERS{1'b0}};
    for (user_offset = USERS - 1; user_offset >= 0; user_offset = user_offset - 1) begin
      user_index = {{(32 - USER_W) {1'b0}}, priority_reg} + user_offset;
      if (user_index >= USERS) begin
        user_index = user_index - USERS;
      end
      if (req_valid[user_index]) begin
        grant_any  = 1'b1;
        grant_user = user_index[USER_W-1:0];
      end
    end
    if (grant_any && !flush && rst_n) begin
      grant_onehot[grant_user] = 1'b1;
    end
  end

  assign req_ready = grant_onehot;

  wire                  accept = grant_any && !flush && rst_n;
  wire [RECIP_IN_W-1:0] accept_data = req_data[grant_user*RECIP_IN_W+:RECIP_IN_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      priority_reg <= {USER_W{1'b0}};
    end else if (accept) begin
      if (grant_user == USER_LAST) begin
        priority_reg <= {USER_W{1'b0}};
      end else begin
        priority_reg <= grant_user + 1'b1;
      end
    end
  end

  reg [RECIP_IN_W-1:0] input_reg;

  // Control pipeline: valid, user and zero flag through eleven stages
  localparam STAGES = 11;
  reg     [     STAGES-1:0] valid_reg;
  reg     [     USER_W-1:0] user_reg  [0:STAGES-1];
  reg     [     STAGES-1:0] zero_reg;
  reg     [RECIP_EXP_W-1:0] exp_reg   [1:STAGES-1];
  integer                   stage;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0], accept};
    end
  end

  always @(posedge clk) begin
    user_reg[0] <= grant_user;
    zero_reg[0] <= (accept_data == {RECIP_IN_W{1'b0}});
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      user_reg[stage] <= user_reg[stage-1];
      zero_reg[stage] <= zero_reg[stage-1];
    end
    exp_reg[1] <= bit_length(input_reg);
    for (stage = 2; stage < STAGES; stage = stage + 1) begin
      exp_reg[stage] <= exp_reg[stage-1];
    end
  end

  // Input, zero taken as one

  always @(posedge clk) begin
    if (accept_data == {RECIP_IN_W{1'b0}}) begin
      input_reg <= {{(RECIP_IN_W - 1) {1'b0}}, 1'b1};
    end else begin
      input_reg <= accept_data;
    end
  end

  // Normalize
  reg [RECIP_IN_W-1:0] value_reg;

  always @(posedge clk) begin
    value_reg <= input_reg;
  end

  wire [NORM_W-1:0] mantissa = value_reg << (NORM_W - exp_reg[1]);
  reg  [NORM_W-1:0] mantissa_reg;
  reg  [SEED_W-1:0] seed_reg;

  always @(posedge clk) begin
    mantissa_reg <= mantissa;
    seed_reg     <= seed(mantissa[NORM_W-2-:RECIP_SEED_IDX_W]);
  end

  // First iteration
  reg [  P1_W-1:0] p1_reg;
  reg [NORM_W-1:0] mantissa_d_reg;
  reg [SEED_W-1:0] seed_d_reg;

  always @(posedge clk) begin
    p1_reg         <= mantissa_reg * seed_reg;
    mantissa_d_reg <= mantissa_reg;
    seed_d_reg     <= seed_reg;
  end

  // Each rounding keeps the upper bits of its sum and drops the rest
  /* verilator lint_off UNUSEDSIGNAL */
  localparam [P1_W:0] P1_BIAS = (29'd1 << 28) + (29'd1 << 10);
  wire [P1_W:0] t1_full = P1_BIAS - {1'b0, p1_reg};
  reg [T1_W-1:0] t1_reg;
  reg [NORM_W-1:0] mantissa_e_reg;
  reg [SEED_W-1:0] seed_e_reg;

  always @(posedge clk) begin
    t1_reg         <= t1_full[11+:T1_W];
    mantissa_e_reg <= mantissa_d_reg;
    seed_e_reg     <= seed_d_reg;
  end

  reg [  P2_W-1:0] p2_reg;
  reg [NORM_W-1:0] mantissa_f_reg;

  always @(posedge clk) begin
    p2_reg         <= seed_e_reg * t1_reg;
    mantissa_f_reg <= mantissa_e_reg;
  end

  wire [P2_W:0] y1_full = {1'b0, p2_reg} + 28'd128;
  reg [Y1_W-1:0] y1_reg;
  reg [NORM_W-1:0] mantissa_g_reg;

  always @(posedge clk) begin
    y1_reg         <= y1_full[8+:Y1_W];
    mantissa_g_reg <= mantissa_f_reg;
  end

  // Second iteration
  reg [P3_W-1:0] p3_reg;
  reg [Y1_W-1:0] y1_h_reg;

  always @(posedge clk) begin
    p3_reg   <= mantissa_g_reg * y1_reg;
    y1_h_reg <= y1_reg;
  end

  localparam [P3_W:0] P3_BIAS = (37'd1 << 36) + (37'd1 << 17);
  wire [  P3_W:0] t2_full = P3_BIAS - {1'b0, p3_reg};
  reg  [T2_W-1:0] t2_reg;
  reg  [Y1_W-1:0] y1_i_reg;

  always @(posedge clk) begin
    t2_reg   <= t2_full[18+:T2_W];
    y1_i_reg <= y1_h_reg;
  end

  reg [P4_W-1:0] p4_reg;

  always @(posedge clk) begin
    p4_reg <= y1_i_reg * t2_reg;
  end

  // Round and clamp to [2^16, 2^17 - 1]
  wire [         P4_W:0] y2_full = {1'b0, p4_reg} + (37'd1 << 17);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      P4_W-18:0] y2 = y2_full[P4_W:18];
  reg  [RECIP_OUT_W-1:0] result_reg;

  always @(posedge clk) begin
    if (y2 > {2'b00, R_MAX}) begin
      result_reg <= R_MAX;
    end else if (y2 < {2'b00, R_MIN}) begin
      result_reg <= R_MIN;
    end else begin
      result_reg <= y2[RECIP_OUT_W-1:0];
    end
  end

  genvar user_gen;
  generate
    for (user_gen = 0; user_gen < USERS; user_gen = user_gen + 1) begin : g_rsp
      assign rsp_valid[user_gen] = valid_reg[STAGES-1] && (user_reg[STAGES-1] == user_gen) && !flush && rst_n;
    end
  endgenerate

  assign rsp_data = result_reg;
  assign rsp_exp  = exp_reg[STAGES-1];
  assign rsp_sat  = zero_reg[STAGES-1];

endmodule
