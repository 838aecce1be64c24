// ============================================================================
// coverage.vlt : testbench files left out of coverage
// ============================================================================
`verilator_config
coverage_off -file "dv/top/*"
coverage_off -file "dv/unit/*"
coverage_off -file "dv/formal/*"
coverage_off -file "dv/gate/*"
