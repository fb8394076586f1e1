+incdir+rtl/include
rtl/common/icn_sync.v
rtl/common/icn_reset_sync.v
rtl/mac/icn_tx_release.v
rtl/common/icn_cdc_fifo.v
rtl/common/icn_ram_sp.v
rtl/common/icn_ram_1r1w.v
rtl/common/icn_crc32.v
rtl/common/icn_arb_rr.v
rtl/common/icn_sync_fifo.v
rtl/common/icn_tick.v
rtl/mac/icn_spur_port.v
rtl/mac/icn_trunk_port.v
rtl/bqm/icn_bqm.v
rtl/bqm/icn_bqm_writer.v
rtl/egress/icn_egress_editor.v
rtl/egress/icn_bqm_reader.v
rtl/egress/icn_sched_pick.v
rtl/egress/icn_sched_time.v
rtl/egress/icn_sched_window.v
rtl/egress/icn_sched_gate.v
rtl/egress/icn_sched_fit.v
rtl/egress/icn_sched_cbs.v
rtl/egress/icn_sched_cfg.v
rtl/egress/icn_sched_regs.v
rtl/egress/icn_sched.v
rtl/hdr/icn_hdr.v
rtl/hdr/icn_fwd.v
rtl/fe/icn_fe.v
rtl/sw/icn_regs.v
rtl/sw/icn_mib.v
rtl/sw/icn_host.v
rtl/sw/icn_time.v
rtl/hdr/icn_fwd_vlan.v
rtl/hdr/icn_fwd_regs.v
rtl/hdr/icn_fwd_fdb.v
rtl/bqm/icn_bqm_rr.v
rtl/bqm/icn_bqm_pick.v
rtl/bqm/icn_bqm_buffer.v
rtl/bqm/icn_bqm_alloc.v
rtl/bqm/icn_bqm_finfo.v
rtl/bqm/icn_bqm_desc.v
rtl/bqm/icn_bqm_sel.v
rtl/bqm/icn_bqm_first.v
rtl/bqm/icn_bqm_ones.v
rtl/bqm/icn_bqm_qm_issue.v
rtl/bqm/icn_bqm_qm_state.v
rtl/bqm/icn_bqm_qm_refs.v
rtl/bqm/icn_bqm_qm.v
rtl/bqm/icn_bqm_admit.v
rtl/bqm/icn_bqm_regs.v
rtl/mac/icn_mac_rx_line.v
rtl/mac/icn_spur_mac_rx.v
rtl/mac/icn_trunk_mac_rx.v
rtl/mac/icn_mac_fcs_check.v
rtl/mac/icn_spur_rx_guard.v
rtl/mac/icn_mac_fcs_gen.v
rtl/mac/icn_mac_tx_codec.v
rtl/mac/icn_mac_merge_tx.v
rtl/mac/icn_mac_merge_rx.v
rtl/mac/icn_mac_merge_verify.v
rtl/mac/icn_mac_merge.v
rtl/mac/icn_mac_tx_line.v
rtl/mac/icn_spur_tx_guard.v
rtl/mac/icn_mac_mib_queue.v
rtl/reasm/icn_reassembly_port.v
rtl/reasm/icn_reassembly.v
rtl/top/icn_switch.v
rtl/ts/icn_ts_rx_capture.v
rtl/ts/icn_ts_tx_capture.v
rtl/ts/icn_ts_adjust.v
rtl/ts/icn_ts_comp.v
rtl/ts/icn_ts_port.v
rtl/ts/icn_ts_rx_store.v
rtl/ts/icn_ts_tx_track.v
rtl/ts/icn_ts_regs.v
rtl/ts/icn_ts.v
rtl/hdr/icn_stream_id.v
rtl/frer/icn_frer_vector.v
rtl/frer/icn_frer_history.v
rtl/frer/icn_frer_timer.v
rtl/frer/icn_frer_latent.v
rtl/frer/icn_frer_seqgen.v
rtl/frer/icn_frer_issue.v
rtl/frer/icn_frer_pipe.v
rtl/frer/icn_frer_counters.v
rtl/frer/icn_frer_regs.v
rtl/frer/icn_frer.v
rtl/frer/icn_frer_rtag_edit.v
rtl/qci/icn_qci_match.v
rtl/qci/icn_qci_issue.v
rtl/qci/icn_qci_meter.v
rtl/qci/icn_qci_pipe.v
rtl/qci/icn_qci_gate.v
rtl/qci/icn_qci_counters.v
rtl/qci/icn_qci_regs.v
rtl/qci/icn_qci.v
