// Bound assertions for gsic_recip: grant, request holding, no starvation,
// and one answer per accepted request exactly 11 cycles later.
module gsic_recip_checker #(
    parameter USERS = 2
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        flush,
    input logic [           USERS-1:0] req_valid,
    input logic [           USERS-1:0] req_ready,
    input logic [USERS*RECIP_IN_W-1:0] req_data,
    input logic [           USERS-1:0] rsp_valid,
    input logic [     RECIP_OUT_W-1:0] rsp_data,
    input logic [     RECIP_EXP_W-1:0] rsp_exp,
    input logic                        rsp_sat
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LATENCY = 11;
  localparam WAIT_W = $clog2(USERS + 1);

  // Accepted requests, aged until their answer is due; a flush drops them
  logic [USERS-1:0] due[LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int i = 0; i < LATENCY; i++) due[i] <= '0;
    end else begin
      due[0] <= req_valid & req_ready;
      for (int i = 1; i < LATENCY; i++) due[i] <= due[i-1];
    end
  end

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_ready));

  a_grant_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) (req_ready & ~req_valid) == '0);

  a_no_grant_in_reset :
  assert property (@(posedge clk) (!rst_n || flush) |-> req_ready == '0);

  a_answer_on_time :
  assert property (@(posedge clk) disable iff (!rst_n || flush) rsp_valid == due[LATENCY-1]);

  a_answer_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rsp_valid));

  a_mantissa_range :
  assert property (@(posedge clk) disable iff (!rst_n) (rsp_valid != '0) |->
                   (rsp_data >= 17'd65536) && (rsp_exp >= 1) && (rsp_exp <= RECIP_IN_W));

  a_zero_answer :
  assert property (@(posedge clk) disable iff (!rst_n) (rsp_valid != '0) && rsp_sat |->
                   (rsp_exp == 1) && (rsp_data == 17'd131071));

  genvar user;
  generate
    for (user = 0; user < USERS; user++) begin : g_user
      // Cycles this request has waited so far. The round robin passes every
      // other user at most once, so a request waits at most USERS - 1 cycles.
      logic [WAIT_W-1:0] wait_cnt;
      always_ff @(posedge clk) begin
        if (!rst_n || flush || !req_valid[user] || req_ready[user]) wait_cnt <= '0;
        else if (wait_cnt != WAIT_W'(USERS)) wait_cnt <= wait_cnt + 1'b1;
      end

      a_no_starvation :
      assert property (@(posedge clk) disable iff (!rst_n || flush)
                       req_valid[user] && !req_ready[user] |-> wait_cnt < WAIT_W'(USERS - 1));

      a_request_held :
      assert property (@(posedge clk) disable iff (!rst_n || flush)
                       req_valid[user] && !req_ready[user] |=> req_valid[user] &&
                       $stable(
          req_data[user*RECIP_IN_W+:RECIP_IN_W]
      ));
    end
  endgenerate

endmodule

bind gsic_recip gsic_recip_checker #(
    .USERS(USERS)
) u_gsic_recip_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .req_data (req_data),
    .rsp_valid(rsp_valid),
    .rsp_data (rsp_data),
    .rsp_exp  (rsp_exp),
    .rsp_sat  (rsp_sat)
);
