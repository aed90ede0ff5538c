`verilator_config
// line coverage of the design only; the cover properties of dv/coverage are user coverage
// and are kept
coverage_off -file "*dv/*"
