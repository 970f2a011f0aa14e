// Port checker of gsic_soft, in the RTL runs only, because the netlist keeps
// no module of that name. gsic_soft exists only from release 1.1 on, and a
// bind to a module that is not elaborated is left out.
bind gsic_soft gsic_soft_port_checker soft_port_checker (.*);
