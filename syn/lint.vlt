`verilator_config

// assertions sample rst_n in their disable iff, which is not a second reset style
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'*"

// the shared package holds constants for every unit, and one build uses only some
lint_off -rule UNUSEDPARAM -file "*kyl_pkg.sv"

// the parity package also holds the register map and widths that other units take at integration
lint_off -rule UNUSEDPARAM -file "*kyl_par_pkg.sv"

// each macro family keeps its models together in one file
lint_off -rule DECLFILENAME -file "*dv/macros/*"

// the cells are linted one at a time from one file list, and the skid and the arbiter use no RAM
// constant
lint_off -rule UNUSEDPARAM -file "*kyl_ram_pkg.sv"
