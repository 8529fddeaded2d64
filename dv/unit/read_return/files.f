rtl/sbm_pkg.sv
rtl/sbm_ram_1r1w.sv
rtl/sbm_regfile_2w2r.sv
rtl/sbm_ecc_encode.sv
rtl/sbm_ecc_decode.sv
rtl/sbm_read_return_pc.sv
rtl/sbm_read_return.sv
rtl/chk/sbm_ram_1r1w_chk.sv
rtl/chk/sbm_regfile_2w2r_chk.sv
rtl/chk/sbm_read_return_pc_chk.sv
rtl/chk/sbm_read_return_chk.sv
dv/unit/read_return/tb_read_return.sv
