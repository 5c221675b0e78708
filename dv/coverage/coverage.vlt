// =============================================================================
// coverage.vlt : line and branch counters for the RTL only
// =============================================================================

`verilator_config

coverage_off -file "dv/tb/*"
coverage_off -file "dv/unit/*"
coverage_off -file "dv/model/*"
coverage_off -file "dv/coverage/*"
