`verilator_config

// With fewer ports, the per-port bits of the absent ports have no logic to read them
lint_off -rule UNUSEDSIGNAL -file "rtl/top/icn_switch.v" -match "Bits of signal are not used*"

// Smaller tables leave the upper bits of entry numbers without a reader
lint_off -rule UNUSEDSIGNAL -file "rtl/hdr/icn_stream_id.v" -match "Bits of signal are not used*"
lint_off -rule UNUSEDSIGNAL -file "rtl/hdr/icn_fwd_fdb.v" -match "Bits of signal are not used*"
lint_off -rule UNUSEDSIGNAL -file "rtl/qci/*" -match "Bits of signal are not used*"
lint_off -rule UNUSEDSIGNAL -file "rtl/bqm/*" -match "Bits of signal are not used*"
lint_off -rule UNUSEDSIGNAL -file "rtl/frer/*" -match "Bits of signal are not used*"
