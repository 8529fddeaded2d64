rtl/sbm_pkg.sv
rtl/sbm_ecc_encode.sv
rtl/sbm_ecc_wrdata.sv
rtl/chk/sbm_ecc_wrdata_chk.sv
dv/unit/ecc_wrdata/tb_ecc_wrdata.sv
