rtl/mhn_ack_lane.v
rtl/mhn_atomic_alu.v
rtl/mhn_data_buffer.v
rtl/mhn_db_banks.v
rtl/mhn_db_copy.v
rtl/mhn_db_dat_out.v
rtl/mhn_db_din_queue.v
rtl/mhn_db_fill.v
rtl/mhn_db_hold.v
rtl/mhn_db_row_bits.v
rtl/mhn_db_unexpected.v
rtl/mhn_err_log.v
rtl/mhn_fifo_control.v
rtl/mhn_err_merge.v
rtl/mhn_err_count.v
rtl/mhn_err_regs.v
rtl/mhn_mem_if.v
rtl/mhn_mi_read.v
rtl/mhn_mi_write.v
rtl/mhn_proto_actions.v
rtl/mhn_proto_engine.v
rtl/mhn_ram_128x64.v
rtl/mhn_ram_256x256.v
rtl/mhn_ram_64x256.v
rtl/mhn_ram_128x64_1r1w.v
rtl/mhn_req_credit.v
rtl/mhn_req_decode.v
rtl/mhn_req_ingress.v
rtl/mhn_se_check.v
rtl/mhn_se_class.v
rtl/mhn_se_job_read.v
rtl/mhn_se_expiry.v
rtl/mhn_se_build_fields.v
rtl/mhn_se_faults.v
rtl/mhn_se_source.v
rtl/mhn_se_fault_queue.v
rtl/mhn_se_table_read.v
rtl/mhn_se_jobs.v
rtl/mhn_rr_arbiter.v
rtl/mhn_se_rsp_queue.v
rtl/mhn_se_send.v
rtl/mhn_se_timer.v
rtl/mhn_sf_handoff.v
rtl/mhn_sf_line_addr.v
rtl/mhn_sf_release.v
rtl/mhn_sf_resolve.v
rtl/mhn_sf_row_update.v
rtl/mhn_sf_sweep_row.v
rtl/mhn_sf_wq.v
rtl/mhn_sf_bank_ram.v
rtl/mhn_snoop_engine.v
rtl/mhn_snoop_filter.v
rtl/mhn_stash_unit.v
rtl/mhn_tracker.v
rtl/mhn_tracker_cam.v
rtl/mhn_tracker_chain.v
rtl/mhn_tracker_record.v
rtl/mhn_tracker_clear_pick.v
rtl/mhn_tracker_front.v
rtl/mhn_tracker_in.v
rtl/mhn_tracker_out.v
rtl/mhn_tracker_rsp_arb.v
rtl/mhn_tracker_action.v
rtl/mhn_tracker_reply.v
rtl/mhn_tracker_wait.v
rtl/mhn_tracker_phase.v
rtl/mhn_tracker_fault.v
rtl/mhn_tracker_pace.v
rtl/mhn_tracker_reserve.v
rtl/mhn_slice.v
