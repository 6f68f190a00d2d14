`verilator_config

// The lint tops only give the units a context; their own nets are undriven or unused on purpose.
lint_off -rule UNDRIVEN -file "*dv/lint/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/lint/*"
lint_off -rule UNUSEDPARAM -file "*dv/lint/*"
