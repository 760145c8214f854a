# Gate-level stream build clocks (ps)

# The netlist is simulated, not timed, so only the mapping target is set here.
set clk_period 2083
create_clock -name clk_noc -period $clk_period [get_ports clk_noc]
create_clock -name clk_tile -period 1667 [get_ports clk_tile]
set_clock_groups -asynchronous -group clk_noc -group clk_tile
