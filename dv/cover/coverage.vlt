`verilator_config

// Only rtl/ is measured, so the testbench code carries no counters.
coverage_off -file "*/dv/tb/*"
coverage_off -file "*/dv/unit/*"
coverage_off -file "*/dv/formal/*"
