`verilator_config

// The package is shared by every unit and each unit uses only part of it.
lint_off -rule UNUSEDPARAM -file "*rtl/sbm_pkg.sv"

// QoS and urgency ride in the arbiter payload for its own use and are not needed after the grant.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sbm_top.sv" -match "*_lane_access*"

// Every APB write writes the whole register and the byte offset of the address is ignored.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sbm_regs.sv" -match "*apb_pstrb*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sbm_regs.sv" -match "*apb_paddr*"

// Every unit takes the whole configuration and reads only its own fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/*.sv" -match "*'cfg'*"

// Checkers take the unit's structs whole and look at the fields their properties need.
lint_off -rule UNUSEDSIGNAL -file "*rtl/chk/*"

// Issue-pipeline strobes that only the bound scheduler checker observes.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sbm_scheduler.sv" -match "*'fire_write'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sbm_scheduler.sv" -match "*'fwd_s1'*"

// ECC_CTRL.EN and the init table's ECC mode bit load the static ecc_enable input at the clock edges
// in reset, because their reset value is an input.
lint_off -rule SYNCASYNCNET -file "*rtl/sbm_rst_sync.sv" -match "*sync_q*"
