# Caldera-NoC block constraints (ASAP7 times in ps)

# The flow takes its mapping target from the line that sets clk_period.
set clk_period 2083
set tile_period 1667
source $::env(CLD_ROOT)/syn/budgets.tcl

# Network clock
create_clock -name clk_noc -period $clk_period [get_ports -quiet {clk_i clk_noc_i}]
cld_clock_reference clk_noc

# Tile clock of the initiator and stream interfaces
set tile_clock_port [get_ports -quiet clk_tile_i]
set has_tile [expr {[llength $tile_clock_port] > 0}]
if {$has_tile} {
  create_clock -name clk_tile -period $tile_period $tile_clock_port
  cld_clock_reference clk_tile
  cld_clock_crossings clk_noc $clk_period clk_tile $tile_period
}

# Sort the ports by clock and budget
set has_host [expr {[llength [get_ports -quiet apb_req_i*]] > 0}]
set tile_inputs {}
set interface_inputs {}
set link_inputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {[string match clk_* $name]} {
    continue
  } elseif {$has_tile && [regexp {^(axi_req_i|tx_i|rx_ready_i|rst_tile_ni)} $name]} {
    lappend tile_inputs $port
  } elseif {[regexp {^(axi_rsp_i|ap_tx_i|ap_rx_ready_i|apb_req_i)} $name]} {
    lappend interface_inputs $port
  } else {
    lappend link_inputs $port
  }
}
set tile_outputs {}
set interface_outputs {}
set link_outputs {}
foreach port [all_outputs] {
  set name [get_full_name $port]
  if {$has_tile && [regexp {^(axi_rsp_o|tx_ready_o|rx_o)} $name]} {
    lappend tile_outputs $port
  } elseif {[regexp {^(axi_req_o|ap_tx_ready_o|ap_rx_o|apb_rsp_o)} $name] ||
      ($has_host && $name eq "irq_o")} {
    lappend interface_outputs $port
  } else {
    lappend link_outputs $port
  }
}

# Constrain the network side
cld_input_delays clk_noc $clk_period $link_fraction $link_inputs
cld_output_delays clk_noc $clk_period $link_fraction $link_outputs
cld_input_delays clk_noc $clk_period $interface_fraction $interface_inputs
cld_output_delays clk_noc $clk_period $interface_fraction $interface_outputs

# Constrain the tile side
if {$has_tile} {
  cld_input_delays clk_tile $tile_period $interface_fraction $tile_inputs
  cld_output_delays clk_tile $tile_period $interface_fraction $tile_outputs
}

# Charge the router's local input for its short link
# The five link inputs are packed into one bus, and the local port is its top fifth.
set link_bits [llength [get_ports -quiet {in_flit_i*}]]
set local_inputs {}
foreach port [get_ports -quiet {in_flit_i*}] {
  if {[regexp {\[([0-9]+)\]$} [get_full_name $port] match bit] && $bit >= 4 * $link_bits / 5} {
    lappend local_inputs $port
  }
}
cld_input_delays clk_noc $clk_period $short_link_fraction $local_inputs

# Position straps are tied to constants at each instance, so no path starts there.
# The stream endpoint copies its node strap to the receive TDEST (rx_o), so those
# outputs are constant too and stay untimed.
set strap_inputs [get_ports -quiet {node_id_i* port_present_i* port_region_i* endpoint_i* ap_mask_i*}]
if {[llength $strap_inputs] > 0} {
  set_false_path -from $strap_inputs
}
