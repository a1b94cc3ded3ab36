`verilator_config

// Package constants serve every unit, and no single build uses them all.
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
