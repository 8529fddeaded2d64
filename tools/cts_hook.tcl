# Port clock on the tree before the hold repair of syn/cts_hold.tcl, so that port paths are
# repaired against the latency that the sign-off checks use.
align_virtual_clocks -follow
source $::env(PNR_SYN_DIR)/cts_hold.tcl
