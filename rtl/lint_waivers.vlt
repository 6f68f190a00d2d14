`verilator_config

// The named configurations are there for every build; each build uses one.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/gr_pkg.sv"
