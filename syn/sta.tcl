# Slow-corner timing of a synthesized Caldera-NoC block

foreach lib $::env(CLD_LIBS) {
  read_liberty $lib
}
read_verilog $::env(CLD_NETLIST)
link_design $::env(CLD_TOP)
read_sdc $::env(CLD_ROOT)/syn/constraints.sdc

report_checks -path_delay max -group_path_count 3
report_wns
report_tns
