rtl/chk/sbm_bank_timing_chk.sv
rtl/chk/sbm_refresh_chk.sv
rtl/chk/sbm_ram_1r1w_chk.sv
rtl/chk/sbm_regfile_2w2r_chk.sv
rtl/chk/sbm_reorder_cam_chk.sv
rtl/chk/sbm_read_queue_chk.sv
rtl/chk/sbm_write_queue_chk.sv
rtl/chk/sbm_scheduler_chk.sv
rtl/chk/sbm_page_policy_chk.sv
rtl/chk/sbm_axi_port_chk.sv
rtl/chk/sbm_axi_port_split_chk.sv
rtl/chk/sbm_axi_port_read_chk.sv
rtl/chk/sbm_port_arb_chk.sv
rtl/chk/sbm_apb_chk.sv
rtl/chk/sbm_init_power_chk.sv
rtl/chk/sbm_dfi_power_chk.sv
rtl/chk/sbm_read_return_pc_chk.sv
rtl/chk/sbm_read_return_chk.sv
rtl/chk/sbm_rmw_buffer_chk.sv
rtl/chk/sbm_scrub_chk.sv
rtl/chk/sbm_bypass_bound_chk.sv
rtl/chk/sbm_ecc_wrdata_chk.sv
rtl/chk/sbm_rh_tracker_chk.sv
rtl/chk/sbm_rh_bound_chk.sv
