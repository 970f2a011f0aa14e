// gsic_recip against the reference model over every 18-bit input, with three
// users requesting at random and one flush in mid-traffic. For the first
// SATURATE cycles every user requests in every cycle, and the grants must be
// shared out equally.

module tb_recip;

  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam USERS = 3;
  localparam INPUTS = 1 << RECIP_IN_W;
  localparam WATCHDOG = 2_000_000;
  localparam FLUSH_AT = 100_000;
  localparam SATURATE = 30_000;

  // Testbench state starts from its declared value at time 0
  /* verilator lint_off PROCASSINIT */
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;

  always #1 clk = ~clk;

  logic [           USERS-1:0] req_valid = '0;
  wire  [           USERS-1:0] req_ready;
  logic [USERS*RECIP_IN_W-1:0] req_data = '0;
  wire  [           USERS-1:0] rsp_valid;
  wire  [     RECIP_OUT_W-1:0] rsp_data;
  wire  [     RECIP_EXP_W-1:0] rsp_exp;
  wire                         rsp_sat;

  gsic_recip #(
      .USERS(USERS)
  ) u_dut (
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

  // Expected answers
  int table_r[INPUTS];
  int table_n[INPUTS];
  int table_sat[INPUTS];

  // Work: each user takes every third input; dropped requests are re-queued
  int todo[USERS][$];
  int in_flight[USERS][$];
  int answered = 0;
  int errors = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Grants in the saturated window, and the longest wait of any request
  int sat_grants[USERS];
  int wait_now[USERS];
  int wait_max = 0;

  // The monitor keeps its counters in blocking updates
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= '0;
    end else if (flush) begin
      // a flush drops everything in flight: offer those inputs again later
      for (int u = 0; u < USERS; u++) begin
        while (in_flight[u].size() > 0) todo[u].push_back(in_flight[u].pop_front());
      end
    end else begin
      for (int u = 0; u < USERS; u++) begin
        if (rsp_valid[u]) begin
          automatic int x = in_flight[u].pop_front();
          answered++;
          if (int'(rsp_data) != table_r[x] || int'(rsp_exp) != table_n[x] ||
              int'(rsp_sat) != table_sat[x]) begin
            errors++;
            if (errors <= 10) begin
              $display("ERROR recip(%0d) = (%0d, %0d, %0d), model (%0d, %0d, %0d)", x, rsp_data,
                       rsp_exp, rsp_sat, table_r[x], table_n[x], table_sat[x]);
            end
          end
        end
        if (req_valid[u] && req_ready[u]) begin
          in_flight[u].push_back(todo[u].pop_front());
          req_valid[u] <= 1'b0;
          if (cycle < SATURATE) sat_grants[u]++;
          wait_now[u] = 0;
        end else if (req_valid[u]) begin
          wait_now[u]++;
          if (wait_now[u] > wait_max) wait_max = wait_now[u];
        end
        // the head of the work list is offered until it is taken
        if ((!req_valid[u] || req_ready[u]) && (todo[u].size() > 0) &&
            ((cycle < SATURATE) || ($urandom_range(
                99
            ) < 70))) begin
          req_valid[u] <= 1'b1;
          req_data[u*RECIP_IN_W+:RECIP_IN_W] <= RECIP_IN_W'(todo[u][0]);
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  initial begin
    string build;
    int fd;
    int r, n, sat;
    if (!$value$plusargs("build=%s", build)) build = "build/unit/recip";
    fd = $fopen({build, "/recip_table.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL tb_recip: cannot open %s/recip_table.txt", build);
      $fatal(1);
    end
    for (int x = 0; x < INPUTS; x++) begin
      if ($fscanf(fd, " %h %h %h", r, n, sat) != 3) begin
        $display("FAIL tb_recip: short table at %0d", x);
        $fatal(1);
      end
      table_r[x]   = r;
      table_n[x]   = n;
      table_sat[x] = sat;
      todo[x%USERS].push_back(x);
    end
    $fclose(fd);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while (answered < INPUTS) begin
      @(posedge clk);
      if (cycle == FLUSH_AT) begin
        flush <= 1'b1;
        @(posedge clk);
        flush <= 1'b0;
      end
      if (cycle > WATCHDOG) begin
        $display("FAIL tb_recip: watchdog, %0d of %0d answered", answered, INPUTS);
        $fatal(1);
      end
    end
    repeat (20) @(posedge clk);
    $display("tb_recip: %0d inputs answered in %0d cycles", answered, cycle);
    $display("tb_recip: saturated grants %0d, %0d, %0d, longest wait %0d cycles", sat_grants[0],
             sat_grants[1], sat_grants[2], wait_max);
    for (int u = 1; u < USERS; u++) begin
      if (sat_grants[u] > sat_grants[0] + 1 || sat_grants[0] > sat_grants[u] + 1) begin
        $display("FAIL tb_recip: unequal grants while every user requests");
        errors++;
      end
    end
    if (sat_grants[0] < SATURATE / USERS - 10) begin
      $display("FAIL tb_recip: %0d grants to user 0 in %0d saturated cycles", sat_grants[0],
               SATURATE);
      errors++;
    end
    if (wait_max > USERS - 1) begin
      $display("FAIL tb_recip: a request waited %0d cycles", wait_max);
      errors++;
    end
    if (errors == 0 && answered == INPUTS) begin
      $display("PASS tb_recip");
      $finish;
    end else begin
      $display("FAIL tb_recip: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
