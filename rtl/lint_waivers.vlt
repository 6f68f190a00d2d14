`verilator_config

// The package holds every named configuration and constant; each build uses some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gr_pkg.sv"

// Derived-width functions read only the fields of the configuration struct they need.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/gr_pkg.sv" -match "*function variable*cfg*"

// The synchronizer output is the asynchronous reset of the core, so it is flopped by both kinds.
lint_off -rule SYNCASYNCNET -file "*rtl/common/gr_rst_sync.sv"

// The register file has no privileged registers, so AXI4-Lite protection bits are not checked.
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/gr_core.sv" -match "*s_axil_*prot*"

// Table reads are answered by port 0's route unit only; the other ports' answers are left open.
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/gr_core.sv" -match "*rt_rd_rsp*"

// A testbench-only flag starts at 0 so the reset assertion can skip the first clock edge.
lint_off -rule PROCASSINIT -file "*rtl/core/gr_core.sv" -match "*clock_seen*"

// The top-level admission check compares counts 16 cycles back; it runs in simulation only.
lint_off -rule TICKCOUNT -file "*rtl/core/gr_core.sv" -match "*$past*"

// Each tree node reads two nodes of the level below it in one array, so the loop reported is
// between elements, not signals. Lint runs without the DFG pass, which would otherwise split it.
lint_off -rule UNOPTFLAT -file "*rtl/xbar/gr_xbar_tree.sv" -match "*node*"
