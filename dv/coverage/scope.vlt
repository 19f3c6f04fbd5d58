// Coverage scope of make coverage: RTL only, plus the cover points of the checkers
`verilator_config
coverage_off -file "dv/*"
