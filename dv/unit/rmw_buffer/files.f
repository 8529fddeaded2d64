rtl/sbm_pkg.sv
rtl/sbm_regfile_2w2r.sv
rtl/sbm_rmw_buffer.sv
rtl/chk/sbm_regfile_2w2r_chk.sv
rtl/chk/sbm_rmw_buffer_chk.sv
dv/unit/rmw_buffer/tb_rmw_buffer.sv
