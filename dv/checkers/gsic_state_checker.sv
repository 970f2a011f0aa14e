// Bound assertions that every encoded state register holds a defined code.
// LEGAL has one bit per code, set where the RTL names the state.
module gsic_state_checker #(
    parameter int          STATE_W = 3,
    parameter logic [31:0] LEGAL   = 32'h0000_00ff
) (
    input logic               clk,
    input logic               rst_n,
    input logic [STATE_W-1:0] state
);

  wire [4:0] code = 5'(state);

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) LEGAL[code])
  else $error("%m: undefined state code %0d", state);

endmodule

// Array exponent sequence, EXP_IDLE to EXP_FLUSH
bind gsic_array gsic_state_checker #(
    .STATE_W(3),
    .LEGAL  (32'h0000_001f)
) u_exp_state_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .state(exp_state_reg)
);

// Inverse sequencer, ST_IDLE to ST_OWNED, where codes 1 and 3 are not used
bind gsic_ldl_seq gsic_state_checker #(
    .STATE_W(5),
    .LEGAL  (32'h0003_fff5)
) u_seq_state_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .state(state_reg)
);

// Ordering phase, PH_IDLE to PH_RELEASE
bind gsic_order gsic_state_checker #(
    .STATE_W(3),
    .LEGAL  (32'h0000_003f)
) u_phase_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .state(phase_reg)
);

// Job state of gsic_regs, JOB_NONE to JOB_END
bind gsic_regs gsic_state_checker #(
    .STATE_W(2),
    .LEGAL  (32'h0000_0007)
) u_job_state_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .state(job_state_reg)
);

// Completion ring, CPL_IDLE to CPL_WAIT
bind gsic_regs_cpl gsic_state_checker #(
    .STATE_W(2),
    .LEGAL  (32'h0000_0007)
) u_cpl_state_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .state(cpl_state_reg)
);

// Descriptor slot, SLOT_EMPTY to SLOT_READY
bind gsic_regs_desc gsic_state_checker #(
    .STATE_W(2),
    .LEGAL  (32'h0000_0007)
) u_slot_state_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .state(state_reg)
);

// Gram phase of gsic_sched, GRAM_DIAG to GRAM_OFF
bind gsic_sched gsic_state_checker #(
    .STATE_W(2),
    .LEGAL  (32'h0000_0007)
) u_gram_phase_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .state(gram_phase_reg)
);
