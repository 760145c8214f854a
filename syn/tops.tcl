# Glue logic check of one build top

set filelist [lindex $argv 0]
set top [lindex $argv 1]
set blocks [lrange $argv 2 end]

# Read the build with its hierarchy
yosys read_slang -D SYNTHESIS --ignore-assertions --blackboxed-module cld_clock_gate --keep-hierarchy \
  --disable-instance-caching=false -f $filelist --top $top
yosys hierarchy -check -top $top

# Empty every timed block and drop the modules below them
# A block elaborated at a parameter set is named after the block with a suffix.
foreach block $blocks {
  yosys blackbox $block ${block}\$*
}
yosys hierarchy -top $top
yosys proc
yosys opt_expr
yosys opt_clean

# List what is left between the blocks
yosys log "tops: modules between $top and its blocks"
yosys ls
yosys select -list {t:$*}

# Fail on any gate, register or operator outside the blocks
yosys select -assert-none {t:$*}
puts "tops: $top holds no logic between its blocks"
