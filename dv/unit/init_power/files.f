rtl/sbm_pkg.sv
rtl/sbm_init_power.sv
rtl/sbm_dfi_mux.sv
rtl/chk/sbm_init_power_chk.sv
dv/unit/init_power/tb_init_power.sv
