rtl/sbm_pkg.sv
rtl/sbm_refresh.sv
rtl/chk/sbm_refresh_chk.sv
dv/unit/refresh/tb_refresh.sv
