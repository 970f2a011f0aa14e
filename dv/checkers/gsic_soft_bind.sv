// Checkers of op SOFT, in the RTL runs only. The prior checker watches the
// ports of gsic_top alone, but the gate-level file list does not carry it.
// gsic_soft exists only from release 1.1 on, and a bind to a module that is
// not elaborated is left out.
bind gsic_top gsic_prior_checker #(
    .NUM_ANT(NUM_ANT),
    .MAX_LAYERS(MAX_LAYERS),
    .AXI_ADDR_W(AXI_ADDR_W)
) prior_checker (.*);

bind gsic_soft gsic_soft_port_checker soft_port_checker (.*);
