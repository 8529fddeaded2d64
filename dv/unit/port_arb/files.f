rtl/sbm_pkg.sv
rtl/sbm_port_arb.sv
rtl/chk/sbm_port_arb_chk.sv
dv/unit/port_arb/port_arb_bench.sv
dv/unit/port_arb/tb_port_arb.sv
