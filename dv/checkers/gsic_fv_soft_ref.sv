// Reference of the xbar queue and slot sums of gsic_soft, shared by the
// soft_queue proof and its concurrent twin: the v, first flag and layer of
// every entry (head at 0), the held sets and the shadow of the slot sums.
module gsic_fv_soft_ref #(
    parameter MAX_LAYERS = 16
) (
    input  logic                       clk,
    input  logic                       active,
    input  logic [                3:0] last_layer,
    input  logic                       push,
    input  logic [                7:0] in_v,
    input  logic                       in_first,
    input  logic                       take,
    input  logic                       set_free,
    output logic [                3:0] count,
    output logic [                3:0] left,
    output logic [                3:0] push_layer,
    output logic [               63:0] entry_v,
    output logic [                7:0] entry_first,
    output logic [               31:0] entry_layer,
    output logic [                1:0] held,
    output logic                       next_set,
    output logic                       group_set,
    output logic                       take_first,
    output logic                       add_valid,
    output logic                       add_first,
    output logic                       add_set,
    output logic [                3:0] add_layer,
    output logic [                7:0] add_v,
    output logic [2*MAX_LAYERS*12-1:0] shadow
);

  localparam int DEPTH = 8;
  localparam int SETS = 2;
  localparam int SUM_W = 12;

  function automatic logic [3:0] layer_after(input logic [3:0] layer, input logic [3:0] last);
    layer_after = (layer == last) ? 4'd0 : layer + 4'd1;
  endfunction

  // Entries
  logic [7:0] ref_v[DEPTH];
  logic ref_first[DEPTH];
  logic [3:0] ref_layer[DEPTH];
  assign left = count - 4'(take);

  always_ff @(posedge clk) begin
    if (!active) begin
      count      <= '0;
      push_layer <= '0;
    end else begin
      count <= left + 4'(push);
      if (push) push_layer <= layer_after(push_layer, last_layer);
      for (int e = 0; e < DEPTH - 1; e++) begin
        if (take) begin
          ref_v[e]     <= ref_v[e+1];
          ref_first[e] <= ref_first[e+1];
          ref_layer[e] <= ref_layer[e+1];
        end
      end
      if (push) begin
        ref_v[left[2:0]]     <= in_v;
        ref_first[left[2:0]] <= in_first;
        ref_layer[left[2:0]] <= push_layer;
      end
    end
  end

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      entry_v[e*8+:8]     = ref_v[e];
      entry_first[e]      = ref_first[e];
      entry_layer[e*4+:4] = ref_layer[e];
    end
  end

  // Held sets, the set of the next group and of the open one
  wire take_set = ref_first[0] ? next_set : group_set;
  assign take_first = take && ref_first[0];

  always_ff @(posedge clk) begin
    if (!active) begin
      held      <= '0;
      next_set  <= 1'b0;
      group_set <= 1'b0;
    end else begin
      held <= held + 2'(take_first) - 2'(set_free);
      if (take_first) begin
        next_set  <= !next_set;
        group_set <= next_set;
      end
    end
  end

  // Shadow of the slot sums: a take adds its v one cycle later, and a
  // group's first entry starts its set afresh
  always_ff @(posedge clk) begin
    if (!active) add_valid <= 1'b0;
    else add_valid <= take;
    if (take) begin
      add_first <= ref_first[0];
      add_set   <= take_set;
      add_layer <= ref_layer[0];
      add_v     <= ref_v[0];
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SETS; s++) begin
      for (int k = 0; k < MAX_LAYERS; k++) begin
        if (!active) begin
          shadow[(s*MAX_LAYERS+k)*SUM_W+:SUM_W] <= '0;
        end else if (add_valid && (add_set == 1'(s))) begin
          if (add_first) begin
            shadow[(s*MAX_LAYERS+k)*SUM_W+:SUM_W] <= (add_layer == 4'(k)) ? SUM_W'(add_v) : '0;
          end else if (add_layer == 4'(k)) begin
            shadow[(s*MAX_LAYERS+k)*SUM_W+:SUM_W] <= shadow[(s*MAX_LAYERS+k)*SUM_W+:SUM_W] +
                SUM_W'(add_v);
          end
        end
      end
    end
  end

endmodule
