`verilator_config

// The shared package defines constants for every unit and build, so each build uses only part of it
lint_off -rule UNUSEDPARAM -file "*cld_pkg.sv"

// Topology functions take the whole configuration struct and read only the fields they need
lint_off -rule UNUSEDSIGNAL -file "*cld_pkg.sv"

// Tile resets enter the crossing FIFOs, which combine the raw resets of both
// domains, and assertions sample resets in their disable conditions
lint_off -rule SYNCASYNCNET -file "*cld_noc_mem*"

// The packet field abort only shares its name with a C library function, and
// the generated C++ renames it
lint_off -rule SYMRSVDWORD -file "*cld_pkg.sv" -match "*abort*"
