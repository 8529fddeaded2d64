rtl/sbm_pkg.sv
rtl/sbm_ram_1r1w.sv
rtl/sbm_reorder_cam.sv
rtl/sbm_read_queue.sv
rtl/sbm_write_queue_rmw.sv
rtl/sbm_write_queue.sv
rtl/chk/sbm_ram_1r1w_chk.sv
rtl/chk/sbm_reorder_cam_chk.sv
rtl/chk/sbm_read_queue_chk.sv
rtl/chk/sbm_write_queue_chk.sv
dv/unit/queues/tb_queues.sv
