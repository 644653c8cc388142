`verilator_config

// line coverage of the shipped RTL only; cover properties of the checkers still count
coverage_off -file "dv/*"
