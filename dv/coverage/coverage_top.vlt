`verilator_config
// tb_top has line points only in the RTL files that no unit testbench builds. Line points on
// the whole design make its build too slow for CI, and the unit testbenches measure the rest.
coverage_off -file "dv/*"
coverage_off -file "rtl/bqm/*"
coverage_off -file "rtl/egress/*"
coverage_off -file "rtl/fe/*"
coverage_off -file "rtl/frer/*"
coverage_off -file "rtl/hdr/*"
coverage_off -file "rtl/mac/*"
coverage_off -file "rtl/macros/*"
coverage_off -file "rtl/qci/*"
coverage_off -file "rtl/reasm/*"
coverage_off -file "rtl/sw/*"
coverage_off -file "rtl/ts/*"
coverage_off -file "rtl/common/icn_arb_rr.v"
coverage_off -file "rtl/common/icn_cdc_fifo.v"
coverage_off -file "rtl/common/icn_crc32.v"
coverage_off -file "rtl/common/icn_ram_1r1w.v"
coverage_off -file "rtl/common/icn_ram_sp.v"
coverage_off -file "rtl/common/icn_reset_sync.v"
coverage_off -file "rtl/common/icn_sync.v"
coverage_off -file "rtl/common/icn_sync_fifo.v"
