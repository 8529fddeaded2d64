# Final layout at the corners in CORNERS, with its parasitics and the unit SDC as written.
# The port clock is aligned with the tree of these corners alone, because one latency for
# both corners would time the fast corner against the tree of the slow one.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 1_2_yosys.sdc
set_propagated_clock [get_clocks clk]
read_spef $::env(RESULTS_DIR)/6_final.spef
align_virtual_clocks -follow
source $::env(PNR_CRITERIA)
