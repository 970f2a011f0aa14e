// Drives gsic_soft_port_checker with the port traffic of a SOFT job of four
// layers and two PRBs, then a SIC job. +trace=NAME breaks one rule.
module tb_soft_port_checker;
  import gsic_tb_pkg::*;

  localparam int LAYERS = 4;

  logic clk = 0;
  logic rst_n = 0;
  always #5 clk = ~clk;

  logic          flush = 0;
  logic          job_start = 0;
  logic [   3:0] cfg_op = 0;
  logic [   4:0] cfg_layers = 0;
  logic          pb_valid = 0;
  logic          pb_ready = 0;
  logic [1023:0] pb_data = 0;
  logic          est_valid = 0;
  logic          est_ready = 0;
  logic [1023:0] est_data = 0;
  logic          est_first = 0;
  logic [   6:0] est_offset = 0;
  logic          vbar_full = 0;
  logic          vbar_full_set = 0;
  logic          vbar_release = 0;
  logic          vbar_release_set = 0;
  logic          xb_valid = 0;
  logic          xb_ready = 0;
  logic [  11:0] xb_data = 0;
  logic          grp_valid = 0;
  logic          grp_ready = 0;
  logic          grp_prb_last = 0;
  logic          recip_req_valid = 0;
  logic          sc_valid = 0;
  logic          sc_ready = 0;
  logic [   3:0] sc_layer = 0;
  logic [  15:0] sc_sinr = 0;
  logic          soft_set_release = 0;
  logic          soft_idle = 1;

  gsic_soft_port_checker port_checker (.*);

  string trace = "legal";

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic start(logic [3:0] op);
    cfg_op = op;
    cfg_layers = LAYERS;
    job_start = 1;
    tick();
    job_start = 0;
    if (trace == "xb_after_start" && op == 4'd2) xb_valid = 1;
    if (trace == "busy_after_start") soft_idle = 0;
    tick();
    xb_valid = 0;
    repeat (3) tick();
  endtask

  // One prior beat, held one cycle before it is taken
  task automatic prior_beat(int unsigned beat);
    pb_valid = 1;
    pb_data  = {32{32'(beat)}};
    tick();
    if (trace == "pb_drop" && beat == 1) pb_valid = 0;
    if (trace == "pb_change" && beat == 1) pb_data = ~pb_data;
    pb_ready = 1;
    tick();
    pb_valid = 0;
    pb_ready = 0;
  endtask

  // x6 entries, the array taking one every other cycle
  task automatic entries(int unsigned count);
    for (int unsigned e = 0; e < count; e++) begin
      xb_valid = 1;
      xb_data  = 12'(e + 1);
      tick();
      if (trace == "xb_change" && e == 2) xb_data = ~xb_data;
      xb_ready = 1;
      tick();
      xb_valid = 0;
      xb_ready = 0;
    end
    if (trace == "xb_take_empty") begin
      xb_ready = 1;
      tick();
      xb_ready = 0;
    end
  endtask

  task automatic handoff(bit prb_last);
    grp_valid = 1;
    grp_ready = 1;
    grp_prb_last = prb_last;
    tick();
    grp_valid = 0;
    grp_ready = 0;
    grp_prb_last = 0;
  endtask

  // The group's scales, layer 0 first, each offered a cycle before sc_ready
  task automatic scales();
    recip_req_valid = 1;
    repeat (3) tick();
    recip_req_valid = 0;
    for (int l = 0; l < LAYERS; l++) begin
      sc_valid = 1;
      sc_layer = 4'(l);
      if (trace == "sc_layer_skip" && l == 2) sc_layer = 4'd3;
      sc_sinr = 16'(100 + l);
      tick();
      if (trace == "sc_drop" && l == 1) sc_valid = 0;
      sc_ready = 1;
      tick();
      sc_valid = 0;
      sc_ready = 0;
    end
  endtask

  task automatic release_set();
    soft_set_release = 1;
    tick();
    soft_set_release = 0;
  endtask

  // A group of each PRB: handoff, scales, then the set's release
  task automatic soft_group(bit prb_last);
    if (trace == "sc_early") scales();
    handoff(prb_last);
    soft_idle = trace == "idle_owing";
    tick();
    if (trace != "sc_early") scales();
    if (trace == "sc_extra") scales();
    tick();
    if (prb_last) release_set();
    if (trace == "release_extra" && prb_last) release_set();
    tick();
    soft_idle = 1;
  endtask

  initial begin
    void'($value$plusargs("trace=%s", trace));
    case_name = trace;
    repeat (3) tick();
    rst_n = 1;
    repeat (3) tick();

    start(4'd2);
    for (int unsigned beat = 0; beat < 3; beat++) prior_beat(beat);
    entries(8);
    soft_group(0);
    soft_group(1);
    entries(8);
    soft_group(1);
    repeat (4) tick();

    // SIC: the release follows the handoff by one cycle
    start(4'd0);
    if (trace == "sic_xb") xb_valid = 1;
    handoff(1);
    soft_idle = 0;
    xb_valid  = 0;
    release_set();
    soft_idle = 1;
    if (trace == "sic_release_extra") release_set();
    repeat (4) tick();

    flush = 1;
    tick();
    flush = 0;
    if (trace == "recip_after_flush") recip_req_valid = 1;
    tick();
    recip_req_valid = 0;
    repeat (4) tick();
    $display("PASS %s: no rule broken", trace);
    $finish;
  end

endmodule
