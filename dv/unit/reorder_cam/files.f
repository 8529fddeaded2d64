rtl/sbm_pkg.sv
rtl/sbm_reorder_cam.sv
rtl/chk/sbm_reorder_cam_chk.sv
dv/unit/reorder_cam/tb_reorder_cam.sv
