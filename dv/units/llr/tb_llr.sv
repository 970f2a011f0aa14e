// Unit test of gsic_llr against the model's vectors (gen.py).

module tb_llr;

  localparam CYCLE_LIMIT = 400000;
  localparam STALL_LIMIT = 2000;
  localparam RATE_RUN = 2000;

  // Testbench state starts from its declared value at time 0
  /* verilator lint_off PROCASSINIT */
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n;
  logic flush;
  logic est_valid;
  wire est_ready;
  logic [11:0] est_re;
  logic [11:0] est_im;
  logic [1:0] est_qam;
  logic [15:0] est_sinr;
  logic est_zero;
  logic est_last;
  wire llr_valid;
  logic llr_ready;
  wire [63:0] llr_data;
  wire [3:0] llr_bytes;
  wire llr_re_done;

  gsic_llr dut (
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

  int v_re[$];
  int v_im[$];
  int v_qam[$];
  int v_sinr[$];
  int v_zero[$];
  int v_last[$];
  int v_bytes[$];
  logic [63:0] v_data[$];

  int errors = 0;
  int cycle = 0;
  string fail_reason = "";

  task automatic fail(input string msg);
    if (errors == 0) fail_reason = msg;
    errors++;
    if (errors <= 10) $display("ERROR @%0d: %s", cycle, msg);
  endtask

  task automatic load_vectors(input string path);
    int fd;
    int code;
    string tok;
    int a, b, c, d, e, f, g;
    logic [63:0] data;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    forever begin
      code = $fscanf(fd, "%s", tok);
      if (code != 1 || tok == "END") break;
      code = $fscanf(fd, "%h %h %h %h %h %h %h %h", a, b, c, d, e, f, g, data);
      if (tok != "V" || code != 8) begin
        fail("bad vector line");
        break;
      end
      v_re.push_back(a);
      v_im.push_back(b);
      v_qam.push_back(c);
      v_sinr.push_back(d);
      v_zero.push_back(e);
      v_last.push_back(f);
      v_bytes.push_back(g);
      v_data.push_back(data);
    end
    $fclose(fd);
    $display("tb_llr: %0d transfers", v_re.size());
  endtask

  // Phases: random stalls on both sides, then full rate, then resets
  localparam PHASE_RANDOM = 0;
  localparam PHASE_PAUSE = 1;
  localparam PHASE_RATE = 2;

  int phase = PHASE_RANDOM;
  int in_idx = 0;
  int out_idx = 0;
  int checked = 0;
  int last_progress = 0;
  bit done_due = 1'b0;
  int done_count = 0;
  int rate_first = -1;
  int rate_accepted = 0;
  int rate_cycles = 0;
  bit hold = 1'b0;

  task automatic drive(input int idx);
    est_re   = v_re[idx][11:0];
    est_im   = v_im[idx][11:0];
    est_qam  = v_qam[idx][1:0];
    est_sinr = v_sinr[idx][15:0];
    est_zero = v_zero[idx][0];
    est_last = v_last[idx][0];
  endtask

  // Input driver and output checker, both at the falling edge for the
  // coming rising edge. Blocking updates are safe there, half a cycle away
  // from the edge the design samples on.
  /* verilator lint_off BLKSEQ */
  always @(negedge clk) begin
    if (!rst_n || flush) begin
      est_valid = 1'b0;
      llr_ready = 1'b0;
      hold = 1'b0;
      if (llr_valid || est_ready || llr_re_done) fail("port active during reset or flush");
    end else begin
      // llr_re_done one cycle after the last byte of an RE is taken
      if (llr_re_done != done_due)
        fail($sformatf("llr_re_done %0b, expected %0b", llr_re_done, done_due));
      done_due  = 1'b0;

      llr_ready = (phase == PHASE_RATE) ? 1'b1 : ($urandom_range(99) >= 30);
      if (llr_valid && llr_ready) begin
        if (out_idx >= in_idx) begin
          fail("LLR transfer with nothing sent");
        end else if (llr_data != v_data[out_idx] || llr_bytes != v_bytes[out_idx][3:0]) begin
          fail($sformatf(
               "transfer %0d: got %016x/%0d, want %016x/%0d (x %03x %03x q%0d s%0d z%0d)",
               out_idx,
               llr_data,
               llr_bytes,
               v_data[out_idx],
               v_bytes[out_idx],
               v_re[out_idx],
               v_im[out_idx],
               v_qam[out_idx],
               v_sinr[out_idx],
               v_zero[out_idx]
               ));
        end
        if (out_idx < v_last.size() && v_last[out_idx] != 0) begin
          done_due = 1'b1;
          done_count++;
        end
        out_idx++;
        checked++;
        last_progress = cycle;
      end

      // A held transfer keeps its payload until it is taken
      if (!hold) begin
        if (in_idx < v_re.size() && (phase == PHASE_RATE || (phase == PHASE_RANDOM && $urandom_range(
                99
            ) < 75))) begin
          drive(in_idx);
          est_valid = 1'b1;
        end else begin
          est_valid = 1'b0;
          est_re = 12'($urandom);
          est_im = 12'($urandom);
        end
      end
      if (est_valid && est_ready) begin
        in_idx++;
        hold = 1'b0;
        if (phase == PHASE_RATE) begin
          if (rate_first < 0) rate_first = cycle;
          rate_accepted++;
          rate_cycles = cycle - rate_first + 1;
        end
      end else begin
        hold = est_valid;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $display("FAIL tb_llr: cycle limit reached");
      $fatal(1);
    end
    if (rst_n && !flush && cycle - last_progress > STALL_LIMIT) begin
      $display("FAIL tb_llr: no LLR transfer for %0d cycles (%0d of %0d)", STALL_LIMIT, out_idx,
               v_re.size());
      $fatal(1);
    end
  end

  // Drop what is in flight: the next output is the next transfer sent
  task automatic cut(input bit by_reset);
    @(negedge clk);
    if (by_reset) rst_n = 1'b0;
    else flush = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    flush = 1'b0;
    out_idx = in_idx;
    done_due = 1'b0;
    last_progress = cycle;
  endtask

  initial begin
    string build_dir;
    int cut_points[4];
    if (!$value$plusargs("build=%s", build_dir)) build_dir = ".";
    rst_n = 1'b0;
    flush = 1'b0;
    est_valid = 1'b0;
    llr_ready = 1'b0;
    load_vectors({build_dir, "/llr_vectors.txt"});
    if (errors != 0) begin
      $display("FAIL tb_llr: %s", fail_reason);
      $fatal(1);
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Random stalls, with a flush and a reset in mid-stream
    cut_points[0] = 3000;
    cut_points[1] = 9000;
    for (int k = 0; k < 2; k++) begin
      while (in_idx < cut_points[k]) @(negedge clk);
      repeat ($urandom_range(5)) @(negedge clk);
      cut(k == 1);
    end

    // Full rate: one transfer per cycle in and out
    while (in_idx < v_re.size() - RATE_RUN) @(negedge clk);
    phase = PHASE_PAUSE;
    while (out_idx < in_idx || hold) @(negedge clk);
    phase = PHASE_RATE;
    while (out_idx < v_re.size()) @(negedge clk);
    repeat (5) @(negedge clk);

    $display("tb_llr: %0d transfers checked, %0d dropped by a flush or reset, %0d RE ends",
             checked, v_re.size() - checked, done_count);
    if (out_idx != v_re.size()) fail("not every transfer came out");
    if (rate_accepted < RATE_RUN - 10) fail("full-rate run too short");
    $display("tb_llr: full rate %0d transfers accepted in %0d cycles", rate_accepted, rate_cycles);
    if (rate_accepted != rate_cycles) fail("not one transfer per cycle at full rate");
    if (errors == 0) begin
      $display("PASS tb_llr");
      $finish;
    end else begin
      $display("FAIL tb_llr: %s", fail_reason);
      $fatal(1);
    end
  end

endmodule
