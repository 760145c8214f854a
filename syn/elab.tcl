# Elaboration checks of one build

set filelist [lindex $argv 0]
set top [lindex $argv 1]

# Read the build without its assertions; the clock gate's latch is the only intended one
yosys read_slang --ignore-assertions --blackboxed-module cld_clock_gate --best-effort-hierarchy \
  -f $filelist --top $top
yosys hierarchy -check -top $top
yosys proc
yosys opt_clean

# Fail on loops, undriven or multiply driven nets
yosys check -assert

# Fail on any latch
yosys select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} %u %u
puts "elab: $top clean"
