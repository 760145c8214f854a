# Port budgets of a Caldera-NoC block (ASAP7 times in ps)

# A mesh link is wire only from the neighbour's output register, and the register and wire
# together take at most this share of the cycle. An output leaves the same share.
set link_fraction 0.15

# The local link also carries the route table read that the router does before its input register
set short_link_fraction 0.30

# A tile, region or host port passes through the other side's port logic after its register
set interface_fraction 0.30

# An interface laid out unit by unit meets at its crossing FIFOs. The read side of a
# crossing has its valid flag and data by the first point. The valid flag and data into the
# write side, and the ready flag into the read side, arrive by the second. The write side's
# ready flag leaves its registers through one gate and is valid by the third.
set crossing_read 0.40
set crossing_accept 0.50
set crossing_ready 0.30

# Between two units of one interface, a signal straight from a register is valid by the
# first point and one decoded from a register by the second. A signal that the receiving
# unit only stores is taken by the third point.
set unit_register 0.15
set unit_decoded 0.30
set unit_handoff 0.50

# In a region wrapper, requests leave the queues of a target interface by the first point
# and responses pass the port multiplexer by the second
set region_request 0.35
set region_response 0.55

# The earliest change is a fast-corner clock-to-output delay with no wire
set earliest_input 40

# The next register's hold time is taken as zero
set earliest_output 0

# Take the port delays from the clock at one of the block's own registers
# The registers on the far side of a port sit on a clock tree like this block's, so a port
# delay counted from the clock source would leave every input a whole insertion delay early
# and fail hold by that much. Before the clock tree is built the reference is the ideal edge.
proc cld_clock_reference {clock} {
  set pins [all_registers -edge_triggered -clock_pins -clock [get_clocks $clock]]
  if {[llength $pins] > 0} {
    set ::cld_reference($clock) [lindex $pins 0]
  }
}

proc cld_reference_args {clock} {
  if {[info exists ::cld_reference($clock)]} {
    return [list -reference_pin $::cld_reference($clock)]
  }
  return {}
}

proc cld_input_delays {clock period fraction ports} {
  if {[llength $ports] == 0} {
    return
  }
  set reference [cld_reference_args $clock]
  set_input_delay -max [expr {$period * $fraction}] -clock $clock {*}$reference $ports
  set_input_delay -min $::earliest_input -clock $clock {*}$reference $ports
}

proc cld_output_delays {clock period fraction ports} {
  if {[llength $ports] == 0} {
    return
  }
  set reference [cld_reference_args $clock]
  set_output_delay -max [expr {$period * $fraction}] -clock $clock {*}$reference $ports
  set_output_delay -min $::earliest_output -clock $clock {*}$reference $ports
}

# Time a port between units by the point of the cycle at which its signal is valid
proc cld_unit_inputs {clock period arrival ports} {
  cld_input_delays $clock $period $arrival $ports
}

proc cld_unit_outputs {clock period arrival ports} {
  cld_output_delays $clock $period [expr {1.0 - $arrival}] $ports
}

# Time the crossings of two asynchronous clocks
# Every crossing passes through a Gray-pointer FIFO or a two-flop synchronizer. Each path
# from one clock to the other, the Gray pointers included, is held to one period of the
# receiving clock without clock latency, so the skew between pointer bits is bounded by the
# layout. Hold is not checked across, because the clocks have no phase relation.
proc cld_clock_crossings {clock_a period_a clock_b period_b} {
  set_max_delay -ignore_clock_latency -from [get_clocks $clock_a] -to [get_clocks $clock_b] $period_b
  set_max_delay -ignore_clock_latency -from [get_clocks $clock_b] -to [get_clocks $clock_a] $period_a
  set_false_path -hold -from [get_clocks $clock_a] -to [get_clocks $clock_b]
  set_false_path -hold -from [get_clocks $clock_b] -to [get_clocks $clock_a]
}
