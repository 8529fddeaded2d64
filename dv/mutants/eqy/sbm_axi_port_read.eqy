[gold]
read_slang gold/rtl/sbm_pkg.sv gold/rtl/sbm_axi_port_read.sv --top sbm_axi_port_read
prep -top sbm_axi_port_read
memory_map
opt_clean

[gate]
read_slang gate/rtl/sbm_pkg.sv gate/rtl/sbm_axi_port_read.sv --top sbm_axi_port_read
prep -top sbm_axi_port_read
memory_map
opt_clean

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
