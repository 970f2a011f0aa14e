// Protocol checkers on both ports of gsic_top. Every checker port carries the
// name of the gsic_top port it watches, so the binds connect them with .*.
// The RTL and the gate-level runs share this file.
bind gsic_top gsic_axi4_checker #(.AXI_ADDR_W(AXI_ADDR_W)) axi4_checker (.*);

bind gsic_top gsic_axil_checker axil_checker (.*);

// The read cut on the ports alone
bind gsic_top gsic_cut_checker #(.AXI_ADDR_W(AXI_ADDR_W)) cut_checker (.*);

// Address and strobes of each write burst on the ports alone
bind gsic_top gsic_wplace_checker #(.AXI_ADDR_W(AXI_ADDR_W)) wplace_checker (.*);

// Prior stream and read areas of every job, on the ports alone
bind gsic_top gsic_prior_checker #(
    .NUM_ANT(NUM_ANT),
    .MAX_LAYERS(MAX_LAYERS),
    .AXI_ADDR_W(AXI_ADDR_W)
) prior_checker (.*);
