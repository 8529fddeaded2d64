rtl/sbm_pkg.sv
rtl/sbm_addr_map.sv
rtl/sbm_axi_port_split.sv
rtl/sbm_axi_port_read.sv
rtl/sbm_axi_port.sv
rtl/chk/sbm_axi_port_chk.sv
rtl/chk/sbm_axi_port_split_chk.sv
rtl/chk/sbm_axi_port_read_chk.sv
dv/unit/axi_port/axi_model_pkg.sv
dv/unit/axi_port/tb_axi_port.sv
