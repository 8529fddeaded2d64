[gold]
read_slang gold/rtl/sbm_pkg.sv gold/rtl/sbm_addr_map.sv gold/rtl/sbm_axi_port_read.sv gold/rtl/sbm_axi_port.sv --top sbm_axi_port
prep -top sbm_axi_port
memory_map
opt_clean

[gate]
read_slang gate/rtl/sbm_pkg.sv gate/rtl/sbm_addr_map.sv gate/rtl/sbm_axi_port_read.sv gate/rtl/sbm_axi_port.sv --top sbm_axi_port
prep -top sbm_axi_port
memory_map
opt_clean

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
