// The RREADY checker also watches the job's configuration and the y stream
// that gsic_rd hands the array, as gsic_top names those nets, so it binds
// only in the RTL runs.
bind gsic_top gsic_rready_checker #(.AXI_ADDR_W(AXI_ADDR_W)) rready_checker (.*);
