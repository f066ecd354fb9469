`verilator_config

// every unit imports the whole package and uses only part of it
lint_off -rule UNUSEDPARAM -file "*rtl/rd2d_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/rd2d_seed_pkg.sv"
