`verilator_config

// The include files declare every shared constant (ICN_*) in each module that includes them
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'ICN_*'"
