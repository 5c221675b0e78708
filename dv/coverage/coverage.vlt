// =============================================================================
// coverage.vlt : keep coverage counters out of the testbenches and model
// =============================================================================

`verilator_config

coverage_off -file "dv/tb/*"
coverage_off -file "dv/unit/*"
coverage_off -file "dv/model/*"
