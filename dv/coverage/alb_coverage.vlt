`verilator_config

// Count line and branch coverage in the design only
coverage_off -file "dv/*"
