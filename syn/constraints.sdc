# Caldera-NoC block constraints (ASAP7 times in ps)

# The flow takes its mapping target from the line that sets clk_period.
set clk_period 2083
set tile_period 1667

# Network clock
create_clock -name clk_noc -period $clk_period [get_ports -quiet {clk_i clk_noc_i}]

# Tile clock of the initiator interface
set tile_clock_port [get_ports -quiet clk_tile_i]
if {[llength $tile_clock_port] > 0} {
  create_clock -name clk_tile -period $tile_period $tile_clock_port

  # The two clocks come from unrelated sources. Every crossing passes through a
  # Gray-pointer FIFO or a two-flop synchronizer, so no path between them is timed.
  set_clock_groups -asynchronous -group clk_noc -group clk_tile
}

# Port budgets
# A link input arrives from the neighbour's output register over wire only, and an output
# leaves the same margin to the next block. The earliest change is one clock-to-output
# delay of a fast-corner flop.
set link_fraction 0.15
set short_link_fraction 0.30
set earliest_input 40
set earliest_output 0

proc constrain_ports {clock period inputs outputs fraction} {
  set latest [expr {$period * $fraction}]
  if {[llength $inputs] > 0} {
    set_input_delay -max $latest -clock $clock $inputs
    set_input_delay -min $::earliest_input -clock $clock $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max $latest -clock $clock $outputs
    set_output_delay -min $::earliest_output -clock $clock $outputs
  }
}

# Sort the ports by clock
set has_tile [expr {[llength $tile_clock_port] > 0}]
set noc_inputs {}
set tile_inputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {[string match clk_* $name]} {
    continue
  } elseif {$has_tile && ([string match axi_req_i* $name] || [string match tx_i* $name] ||
      [string match rx_ready_i* $name] || $name == "rst_tile_ni")} {
    lappend tile_inputs $port
  } else {
    lappend noc_inputs $port
  }
}
set noc_outputs {}
set tile_outputs {}
foreach port [all_outputs] {
  if {$has_tile && [regexp {^(axi_rsp_o|tx_ready_o|rx_o)} [get_full_name $port]]} {
    lappend tile_outputs $port
  } else {
    lappend noc_outputs $port
  }
}

# Constrain the network side
constrain_ports clk_noc $clk_period $noc_inputs $noc_outputs $link_fraction

# Constrain the tile side
if {$has_tile} {
  constrain_ports clk_tile $tile_period $tile_inputs $tile_outputs $link_fraction
}

# Charge the router's local input for its link
# The local input crosses a short link from the interface beside the router, which takes a
# larger share of the cycle than a mesh link. The five link inputs are packed into one bus,
# and the local port is its top fifth.
set link_bits [llength [get_ports -quiet {in_flit_i*}]]
set local_inputs {}
foreach port [get_ports -quiet {in_flit_i*}] {
  if {[regexp {\[([0-9]+)\]$} [get_full_name $port] match bit] && $bit >= 4 * $link_bits / 5} {
    lappend local_inputs $port
  }
}
if {[llength $local_inputs] > 0} {
  set_input_delay -max [expr {$clk_period * $short_link_fraction}] -clock clk_noc $local_inputs
}

# Position straps are tied to constants at each instance, so no path starts there.
# The stream endpoint copies its node strap to the receive TDEST (rx_o), so those
# outputs are constant too and stay untimed.
set strap_inputs [get_ports -quiet {node_id_i* port_present_i* port_region_i* endpoint_i*}]
if {[llength $strap_inputs] > 0} {
  set_false_path -from $strap_inputs
}
