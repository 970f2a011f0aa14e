// Protocol checkers on both ports of gsic_top. Every checker port carries the
// name of the gsic_top port it watches, so the binds connect them with .*.
bind gsic_top gsic_axi4_checker #(.AXI_ADDR_W(AXI_ADDR_W)) axi4_checker (.*);

bind gsic_top gsic_axil_checker axil_checker (.*);

// The read cut on the ports alone. The RREADY checker also watches the job's
// configuration and the y stream that gsic_rd hands the array, as gsic_top
// names those nets.
bind gsic_top gsic_cut_checker #(.AXI_ADDR_W(AXI_ADDR_W)) cut_checker (.*);

bind gsic_top gsic_rready_checker #(.AXI_ADDR_W(AXI_ADDR_W)) rready_checker (.*);
