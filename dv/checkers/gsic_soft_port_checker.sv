// Handshakes, scale groups, vbar sets, set releases and idle of gsic_soft, from its ports
module gsic_soft_port_checker (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire job_start,

    input wire [3:0] cfg_op,
    input wire [4:0] cfg_layers,

    input wire          pb_valid,
    input wire          pb_ready,
    input wire [1023:0] pb_data,

    input wire          est_valid,
    input wire          est_ready,
    input wire [1023:0] est_data,
    input wire          est_first,
    input wire [   6:0] est_offset,

    input wire vbar_full,
    input wire vbar_full_set,
    input wire vbar_release,
    input wire vbar_release_set,

    input wire        xb_valid,
    input wire        xb_ready,
    input wire [11:0] xb_data,

    input wire grp_valid,
    input wire grp_ready,
    input wire grp_prb_last,

    input wire recip_req_valid,

    input wire        sc_valid,
    input wire        sc_ready,
    input wire [ 3:0] sc_layer,
    input wire [15:0] sc_sinr,

    input wire soft_set_release,
    input wire soft_idle
);
  import gsic_tb_pkg::fail;
  import gsic_tb_pkg::hit;
  import gsic_tb_pkg::note;
  `include "gsic_defs.vh"

  // job_start clears every state, and soft_idle may follow that clear
  // through one register of its own
  localparam int IDLE_SETTLE = 2;

  // A handoff reaches gsic_soft's registers at the edge after the
  // handshake, so soft_idle may still be high in the cycle that follows it
  localparam int HANDOFF_SEEN = 1;

  wire clear = flush || job_start;
  wire pb_take = pb_valid && pb_ready;
  wire est_take = est_valid && est_ready;
  wire xb_take = xb_valid && xb_ready;
  wire sc_take = sc_valid && sc_ready;
  wire handoff = grp_valid && grp_ready;

  // The job's op from its job_start, and what the unit owes since then
  logic job_seen;
  logic [3:0] op_reg;
  int unsigned handoffs;
  int unsigned last_handoffs;
  int unsigned scale_groups;
  int unsigned scale_layer;
  int unsigned releases;
  int unsigned settle;
  int unsigned since_handoff;
  int unsigned est_takes;
  logic [1:0] set_full;

  // Totals since reset, for the note at the end of the run
  int unsigned total_pb;
  int unsigned total_est;
  int unsigned total_fulls;
  int unsigned total_xb;
  int unsigned total_handoffs;
  int unsigned total_scale_groups;
  int unsigned total_releases;

  wire soft_job = job_seen && op_reg == OP_SOFT;
  wire first_pass = job_seen && op_reg != OP_SOFT;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      job_seen <= rst_n && (job_seen || job_start);
      op_reg <= !rst_n ? OP_SIC : (job_start ? cfg_op : op_reg);
      handoffs <= 0;
      last_handoffs <= 0;
      scale_groups <= 0;
      scale_layer <= 0;
      releases <= 0;
      settle <= 0;
      since_handoff <= HANDOFF_SEEN + 1;
      est_takes <= 0;
      set_full <= 2'b00;
    end else begin
      if (est_take) est_takes <= est_takes + 1;
      if (vbar_full) set_full[vbar_full_set] <= 1'b1;
      if (vbar_release) set_full[vbar_release_set] <= 1'b0;
      if (settle < IDLE_SETTLE) settle <= settle + 1;
      if (handoff) since_handoff <= 1;
      else if (since_handoff <= HANDOFF_SEEN) since_handoff <= since_handoff + 1;
      if (handoff) handoffs <= handoffs + 1;
      if (handoff && grp_prb_last) last_handoffs <= last_handoffs + 1;
      if (soft_set_release) releases <= releases + 1;
      if (sc_take) begin
        if (scale_layer + 1 >= int'(cfg_layers)) begin
          scale_layer  <= 0;
          scale_groups <= scale_groups + 1;
          hit("soft_scale_group");
        end else begin
          scale_layer <= scale_layer + 1;
        end
      end
    end
  end

  // Valid held with its data until ready, apart from the clear. gsic_rd
  // drops pb_valid in the cycle of a flush or job_start itself, so only pb
  // may abandon its transfer there; xb and sc come from gsic_soft's flops.
  property held_until_ready(valid, ready, payload, abandon);
    @(posedge clk) disable iff (!rst_n) valid && !ready && !clear |=>
        abandon && clear || valid && $stable(
        payload
    );
  endproperty

  a_pb_held :
  assert property (held_until_ready(pb_valid, pb_ready, pb_data, 1'b1))
  else fail("gsic_soft pb: pb_valid dropped or pb_data changed before pb_ready");
  a_est_held :
  assert property (held_until_ready(est_valid, est_ready, {est_data, est_first, est_offset}, 1'b1))
  else
    fail(
        "gsic_soft est: est_valid dropped or est_data, est_first or est_offset changed before est_ready");
  a_est_offset_first :
  assert property (@(posedge clk) disable iff (!rst_n) est_valid && !est_first |-> est_offset == 7'd0)
  else fail($sformatf("gsic_soft est: offset %0d on a beat that starts no run", est_offset));
  a_xb_held :
  assert property (held_until_ready(xb_valid, xb_ready, xb_data, 1'b0))
  else
    fail(
        $sformatf(
        "gsic_soft xb: xb_valid dropped or xb_data changed before xb_ready (was %h)", $past(xb_data)
        ));
  a_sc_held :
  assert property (held_until_ready(sc_valid, sc_ready, {sc_layer, sc_sinr}, 1'b0))
  else
    fail($sformatf(
         "gsic_soft sc: sc_valid dropped or sc_layer/sc_sinr changed before sc_ready (was layer %0d SINR %h)",
         $past(
             sc_layer
         ),
         $past(
             sc_sinr
         )
         ));

  // The array's xb_ready is its take, so it needs an entry
  a_xb_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) xb_ready |-> xb_valid)
  else fail("gsic_soft xb: xb_ready (the array's take) high while xb_valid is low");

  // Inert in SIC and MMSE: no soft symbol and no scale
  a_first_pass_inert :
  assert property (@(posedge clk) disable iff (!rst_n) first_pass |->
                   !xb_valid && !xb_ready && !sc_valid && !est_ready && !vbar_full)
  else
    fail($sformatf(
         "gsic_soft inert in op %0d: xb_valid %0d, xb_ready %0d, sc_valid %0d, est_ready %0d, vbar_full %0d",
         op_reg,
         xb_valid,
         xb_ready,
         sc_valid,
         est_ready,
         vbar_full
         ));

  // A vbar set is full once between its releases, and released only full
  a_vbar_full_once :
  assert property (@(posedge clk) disable iff (!rst_n || clear) vbar_full |->
                   !set_full[vbar_full_set] && !(vbar_release && vbar_release_set == vbar_full_set))
  else fail($sformatf("gsic_soft vbar: set %0d full again before its release", vbar_full_set));
  a_vbar_release_full :
  assert property (@(posedge clk) disable iff (!rst_n || clear) vbar_release && soft_job |->
                   set_full[vbar_release_set])
  else fail($sformatf("gsic_soft vbar: set %0d released before it was full", vbar_release_set));

  // Scales of a group: layers 0 to L-1 in order, only for a group handed over
  a_sc_layer_order :
  assert property (@(posedge clk) disable iff (!rst_n) sc_take |-> int'(sc_layer) == scale_layer &&
                   {1'b0, sc_layer} < cfg_layers)
  else
    fail($sformatf(
         "gsic_soft sc layers in order: scale of layer %0d taken, layer %0d of group %0d (of %0d layers) is next",
         sc_layer,
         scale_layer,
         scale_groups,
         cfg_layers
         ));
  a_sc_group_handed :
  assert property (@(posedge clk) disable iff (!rst_n) sc_take |-> scale_groups < handoffs)
  else
    fail($sformatf(
         "gsic_soft sc one group each: scale of layer %0d of group %0d taken after %0d handoffs",
         sc_layer,
         scale_groups,
         handoffs
         ));

  // Set releases follow handoffs of a PRB's last group, in every op
  a_release_count :
  assert property (@(posedge clk) disable iff (!rst_n) soft_set_release |-> releases < last_handoffs)
  else
    fail($sformatf(
         "gsic_soft set release: release %0d with %0d handoffs of a PRB's last group since job_start",
         releases + 1,
         last_handoffs
         ));

  // Idle only with nothing owed, and idle once the clear has settled
  a_idle_owes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) soft_idle && since_handoff > HANDOFF_SEEN |->
                   releases == last_handoffs && (!soft_job || scale_groups == handoffs) &&
                   scale_layer == 0)
  else
    fail($sformatf(
         "gsic_soft idle: soft_idle high with %0d of %0d last-group handoffs released, %0d of %0d groups with their scales, layer %0d next",
         releases,
         last_handoffs,
         scale_groups,
         handoffs,
         scale_layer
         ));
  a_idle_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) settle >= IDLE_SETTLE && handoffs == 0 &&
                   est_takes == 0 && !clear |-> soft_idle)
  else
    fail(
        "gsic_soft idle: soft_idle low after job_start or flush settled, with no group handed over and no estimate beat");

  // Nothing leaves the unit in the cycle after a clear
  a_quiet_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      clear
  ) && $past(
      rst_n
  ) |-> !xb_valid && !sc_valid && !soft_set_release && !recip_req_valid && !vbar_full)
  else
    fail($sformatf(
         "gsic_soft clear: xb_valid %0d, sc_valid %0d, soft_set_release %0d, recip_req_valid %0d, vbar_full %0d in the cycle after %s",
         xb_valid,
         sc_valid,
         soft_set_release,
         recip_req_valid,
         vbar_full,
         $past(
             flush
         ) ? string'("flush") : string'("job_start")
         ));

  always @(posedge clk) begin
    if (!rst_n) begin
      total_pb <= 0;
      total_est <= 0;
      total_fulls <= 0;
      total_xb <= 0;
      total_handoffs <= 0;
      total_scale_groups <= 0;
      total_releases <= 0;
    end else begin
      total_pb <= total_pb + (pb_take ? 1 : 0);
      total_est <= total_est + (est_take ? 1 : 0);
      total_fulls <= total_fulls + (vbar_full ? 1 : 0);
      total_xb <= total_xb + (xb_take ? 1 : 0);
      total_handoffs <= total_handoffs + (handoff ? 1 : 0);
      total_scale_groups <= total_scale_groups +
          ((sc_take && int'(sc_layer) + 1 >= int'(cfg_layers)) ? 1 : 0);
      total_releases <= total_releases + (soft_set_release ? 1 : 0);
    end
  end

  final
    note($sformatf(
         "gsic_soft port checker: %0d prior beats, %0d estimate beats, %0d vbar sets full, %0d x6 entries, %0d handoffs, %0d groups of scales, %0d set releases",
         total_pb,
         total_est,
         total_fulls,
         total_xb,
         total_handoffs,
         total_scale_groups,
         total_releases
         ));

  cover property (@(posedge clk) disable iff (!rst_n) pb_take);
  cover property (@(posedge clk) disable iff (!rst_n) est_valid && !est_ready);
  cover property (@(posedge clk) disable iff (!rst_n) vbar_full);
  cover property (@(posedge clk) disable iff (!rst_n) xb_take);
  cover property (@(posedge clk) disable iff (!rst_n) sc_valid && !sc_ready);

endmodule
