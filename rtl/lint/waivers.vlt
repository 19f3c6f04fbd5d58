`verilator_config
// Every module includes the whole shared localparam set and uses only part of it
lint_off -rule UNUSEDPARAM -file "*" -match "*RDD_*"
