`verilator_config

// With fewer ports, the per-port bits of the absent ports have no logic to read them
lint_off -rule UNUSEDSIGNAL -file "rtl/top/icn_switch.v" -match "Bits of signal are not used*"
