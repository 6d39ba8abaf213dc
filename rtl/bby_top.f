+incdir+.
bby_pkg.sv
bby_ecc_pkg.sv
bby_src_pkg.sv
bby_unpack_pkg.sv
bby_arbiter.sv
bby_ecc_encode.sv
bby_ecc_decode.sv
bby_fifo.sv
bby_airtime.sv
bby_align.sv
bby_align_cadence.sv
bby_align_credit.sv
bby_align_gain.sv
bby_align_search.sv
bby_align_stream.sv
bby_align_switch.sv
bby_cdc.sv
bby_cdc_event.sv
bby_cdc_fifo.sv
bby_cdc_gray.sv
bby_cdc_hold.sv
bby_cellmgr.sv
bby_cellmgr_free.sv
bby_cellmgr_group.sv
bby_cellmgr_link.sv
bby_cellmgr_read.sv
bby_csr.sv
bby_csr_budget.sv
bby_csr_coef.sv
bby_csr_ecc.sv
bby_csr_counter.sv
bby_csr_counters.sv
bby_csr_enable_check.sv
bby_csr_irq.sv
bby_csr_streams.sv
bby_csr_switch.sv
bby_csr_global.sv
bby_csr_eaxc.sv
bby_playout_decide.sv
bby_playout_gate.sv
bby_playout_rate.sv
bby_playout_result.sv
bby_playout.sv
bby_ram_sp.sv
bby_reassembly_scan.sv
bby_reassembly_records.sv
bby_reassembly_free.sv
bby_reassembly_intake.sv
bby_reassembly_lookup.sv
bby_reassembly_table.sv
bby_reassembly_output.sv
bby_reassembly_length.sv
bby_reassembly.sv
bby_reorder.sv
bby_rx_parse.sv
bby_rx_parse_header.sv
bby_rx_parse_inject.sv
bby_rx_parse_pack.sv
bby_rx_parse_release.sv
bby_src.sv
bby_src_engine.sv
bby_src_history.sv
bby_src_multiply.sv
bby_src_reduce.sv
bby_src_route.sv
bby_src_sched.sv
bby_sync_bit.sv
bby_sync_reset.sv
bby_timebase.sv
bby_unpack.sv
bby_unpack_carry.sv
bby_unpack_decode.sv
bby_unpack_engine.sv
bby_unpack_merge.sv
bby_unpack_queue.sv
bby_unpack_read.sv
bby_window.sv
bby_window_rate.sv
bby_top.sv
