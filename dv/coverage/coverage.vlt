`verilator_config
// Line points only for the RTL; the bound checkers keep their cover properties
coverage_off -file "dv/*"
