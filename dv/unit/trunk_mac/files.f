+incdir+rtl/include
rtl/common/icn_sync.v
rtl/common/icn_reset_sync.v
rtl/mac/icn_tx_release.v
rtl/common/icn_cdc_fifo.v
rtl/common/icn_crc32.v
rtl/common/icn_sync_fifo.v
rtl/mac/icn_mac_rx_line.v
rtl/mac/icn_trunk_mac_rx.v
rtl/mac/icn_mac_fcs_check.v
rtl/mac/icn_mac_fcs_gen.v
rtl/mac/icn_mac_tx_codec.v
rtl/mac/icn_mac_merge_tx.v
rtl/mac/icn_mac_merge_rx.v
rtl/mac/icn_mac_merge_verify.v
rtl/mac/icn_mac_merge.v
rtl/mac/icn_mac_tx_line.v
rtl/common/icn_arb_rr.v
rtl/mac/icn_mac_mib_queue.v
rtl/ts/icn_ts_rx_capture.v
rtl/ts/icn_ts_tx_capture.v
rtl/ts/icn_ts_adjust.v
rtl/ts/icn_ts_comp.v
rtl/ts/icn_ts_port.v
rtl/mac/icn_trunk_port.v
dv/sva/icn_trunk_port_sva.sv
dv/sva/icn_mac_fcs_check_sva.sv
dv/sva/icn_mac_merge_sva.sv
dv/unit/merge/wire_window_check.sv
dv/unit/trunk_mac/tb_trunk_mac.sv
