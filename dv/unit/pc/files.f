rtl/sbm_pkg.sv
rtl/sbm_ram_1r1w.sv
rtl/sbm_reorder_cam.sv
rtl/sbm_read_queue.sv
rtl/sbm_write_queue_rmw.sv
rtl/sbm_write_queue.sv
rtl/sbm_page_policy.sv
rtl/sbm_bank_timing.sv
rtl/sbm_refresh.sv
rtl/sbm_rh_tracker.sv
rtl/sbm_sched_batch.sv
rtl/sbm_sched_col_pick.sv
rtl/sbm_sched_held.sv
rtl/sbm_sched_issue_pipe.sv
rtl/sbm_sched_issue_decode.sv
rtl/sbm_scheduler.sv
rtl/sbm_regfile_2w2r.sv
rtl/sbm_rmw_buffer.sv
rtl/sbm_pc.sv
rtl/chk/sbm_ram_1r1w_chk.sv
rtl/chk/sbm_regfile_2w2r_chk.sv
rtl/chk/sbm_reorder_cam_chk.sv
rtl/chk/sbm_read_queue_chk.sv
rtl/chk/sbm_write_queue_chk.sv
rtl/chk/sbm_bank_timing_chk.sv
rtl/chk/sbm_refresh_chk.sv
rtl/chk/sbm_rh_tracker_chk.sv
rtl/chk/sbm_rh_bound_chk.sv
rtl/chk/sbm_scheduler_chk.sv
rtl/chk/sbm_page_policy_chk.sv
rtl/chk/sbm_bypass_bound_chk.sv
dv/unit/bank_timing/timing_check_pkg.sv
dv/unit/pc/tb_pc.sv
