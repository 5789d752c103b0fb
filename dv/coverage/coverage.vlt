// ============================================================================
// coverage.vlt : counters left out of the coverage build
// ============================================================================
`verilator_config

// Testbench, agents, memory models and tests
coverage_off -file "dv/*"

// RTL exclusions, each listed with its reason in exclusions.txt
coverage_off -file "rtl/checkers/*"
