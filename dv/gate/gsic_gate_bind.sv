// Port checkers of the netlist run. The RREADY checker of the RTL runs also
// watches nets inside gsic_top that the netlist does not keep, so it is left out.
bind gsic_top gsic_axi4_checker #(.AXI_ADDR_W(AXI_ADDR_W)) axi4_checker (.*);

bind gsic_top gsic_axil_checker axil_checker (.*);

bind gsic_top gsic_cut_checker #(.AXI_ADDR_W(AXI_ADDR_W)) cut_checker (.*);
