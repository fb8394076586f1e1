dv/sva/icn_handshake_sva.sv
dv/sva/icn_sync_fifo_sva.sv
dv/sva/icn_cdc_fifo_sva.sv
dv/sva/icn_spur_port_sva.sv
dv/sva/icn_trunk_port_sva.sv
dv/sva/icn_mac_fcs_check_sva.sv
dv/sva/icn_bqm_writer_sva.sv
dv/sva/icn_bqm_reader_sva.sv
dv/sva/icn_bqm_pick_sva.sv
dv/sva/icn_bqm_sva.sv
dv/sva/icn_fwd_sva.sv
dv/sva/icn_fe_sva.sv
dv/sva/icn_regs_sva.sv
dv/sva/icn_mib_sva.sv
dv/sva/icn_host_sva.sv
dv/sva/icn_time_sva.sv
dv/sva/icn_reassembly_ghost.sv
dv/sva/icn_reassembly_sva.sv
dv/sva/icn_sched_sva.sv
dv/sva/icn_sched_window_sva.sv
dv/sva/icn_sched_regs_sva.sv
dv/sva/icn_ts_rx_capture_sva.sv
dv/sva/icn_ts_tx_capture_sva.sv
dv/sva/icn_ts_comp_sva.sv
dv/sva/icn_ts_rx_store_sva.sv
dv/sva/icn_ts_tx_track_sva.sv
dv/sva/icn_ts_regs_sva.sv
dv/sva/icn_stream_id_sva.sv
dv/sva/icn_frer_sva.sv
dv/sva/icn_frer_regs_sva.sv
dv/sva/icn_mac_merge_sva.sv
dv/sva/icn_qci_sva.sv
dv/sva/icn_qci_gate_sva.sv
dv/sva/icn_arb_rr_sva.sv
