# Elaboration checks of one build

set filelist [lindex $argv 0]
set top [lindex $argv 1]

# Read the build without its assertions; the clock gate's latch is the only
# intended one. Keep the hierarchy and let slang elaborate each module body
# once per parameter set, so that the 56 copies of a router or interface are
# checked once. Their node straps are ports, so every copy is the same netlist.
yosys read_slang --ignore-assertions --blackboxed-module cld_clock_gate --keep-hierarchy \
  --disable-instance-caching=false -f $filelist --top $top
yosys hierarchy -check -top $top
yosys proc

# Fail on loops, undriven or multiply driven nets. Check before opt_clean too,
# because opt_clean resolves a conflict between a cell and a constant driver
# with only a warning.
yosys check -assert
yosys opt_clean
yosys check -assert

# Fail on any latch
yosys select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} %u %u
puts "elab: $top clean"
