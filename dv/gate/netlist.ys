# Generic-gate netlist for the gate-level runs, read from the merged RTLIL.
# The RAM wrappers come in as black boxes so that simulation uses their models.

# USE_MACRO is a localparam of the wrappers and must not be passed down
setparam -unset USE_MACRO t:gsic_ram_1r1w t:gsic_ram_sp

# The front end makes one box per wrapper with the ports of its first use,
# so we keep each instance's own port widths and skip synth's last hierarchy
# pass, which would cut them to that box. The hierarchy is kept so that a
# module used many times is mapped once.
hierarchy -check -top gsic_top -keep_portwidths
synth -top gsic_top -run coarse:check

# A flop with an enable or a synchronous reset prints as an if, which holds
# its value on an X condition. Muxes in front of plain flops pass the X on.
dffunmap
rename gsic_top gsic_top_netlist
