rtl/sbm_pkg.sv
rtl/sbm_ecc_encode.sv
rtl/sbm_ecc_decode.sv
dv/unit/ecc/tb_ecc.sv
