rtl/sbm_pkg.sv
rtl/sbm_rst_sync.sv
rtl/sbm_ram_1r1w.sv
rtl/sbm_regfile_2w2r.sv
rtl/sbm_counters.sv
rtl/sbm_ecc_regs.sv
rtl/sbm_rh_regs.sv
rtl/sbm_regs.sv
rtl/sbm_init_power.sv
rtl/sbm_ecc_encode.sv
rtl/sbm_ecc_decode.sv
rtl/sbm_ecc_wrdata.sv
rtl/sbm_dfi_mux.sv
rtl/sbm_addr_map.sv
rtl/sbm_axi_port_split.sv
rtl/sbm_axi_port_read.sv
rtl/sbm_axi_port.sv
rtl/sbm_port_arb.sv
rtl/sbm_read_return_pc.sv
rtl/sbm_read_return.sv
rtl/sbm_rmw_buffer.sv
rtl/sbm_scrub.sv
rtl/sbm_reorder_cam.sv
rtl/sbm_read_queue.sv
rtl/sbm_write_queue_rmw.sv
rtl/sbm_write_queue.sv
rtl/sbm_page_policy.sv
rtl/sbm_bank_timing.sv
rtl/sbm_sched_batch.sv
rtl/sbm_sched_col_pick.sv
rtl/sbm_sched_held.sv
rtl/sbm_sched_issue_pipe.sv
rtl/sbm_sched_issue_decode.sv
rtl/sbm_scheduler.sv
rtl/sbm_refresh.sv
rtl/sbm_rh_tracker.sv
rtl/sbm_pc.sv
rtl/sbm_top.sv
