`verilator_config

// Count lines and branches in the RTL only
// The testbench, the C model shells, the RAM macro models and the library
// shells carry no counters, because the report counts rtl/ alone and the
// counters lengthen the compile. SVA cover points and covergroups stay on.
coverage_off -file "dv/*"
coverage_off -file "syn/*"
coverage_off -file "*_prot.sv"
