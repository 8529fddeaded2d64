# LAYOUT UNITS
# Every unit whole, except that the return buffer is laid out as one of its two identical
# pseudo-channel halves, the write queue and the scheduler at half their depths, and the row-hammer
# tracker at a quarter of its entries. The engine and top level are the sum of these units, so
# they are timed only by the top-level synthesis.
PNR_UNITS ?= sbm_addr_map sbm_refresh sbm_init_power sbm_ecc_wrdata sbm_rmw_buffer sbm_scrub \
             sbm_dfi_mux sbm_bank_timing sbm_regs port_arb_read port_arb_write sbm_axi_port \
             write_queue sbm_scheduler sbm_read_queue sbm_page_policy sbm_read_return_pc \
             sbm_rh_tracker

# The port arbiters take the payload widths of the top level, which are $bits(rd_access_t) and
# $bits(wr_access_t) of the package.
PNR_MODULE_port_arb_read := sbm_port_arb
PNR_PARAMS_port_arb_read := PAYLOAD_W=36 IS_WRITE=0
PNR_MODULE_port_arb_write := sbm_port_arb
PNR_PARAMS_port_arb_write := PAYLOAD_W=318 IS_WRITE=1

# The write queue with 32 entries and 64 write-buffer slots, about 24,000 cells. At its full
# depths of 64 and 128 it is about 50,000.
PNR_MODULE_write_queue := sbm_write_queue
PNR_PARAMS_write_queue := DEPTH=32 SLOTS=64

# The scheduler with views of 32 entries, about 22,000 cells. At the full depth of 64 it is about
# 43,000.
PNR_PARAMS_sbm_scheduler := DEPTH=32

# The row-hammer tracker with 16 entries per bank, about 31,000 cells. At the full 64 entries it
# is about 116,000, past the size at which units are laid out whole.
PNR_PARAMS_sbm_rh_tracker := ENTRIES=16

# The DFI mux registers about 2,300 port bits with no logic in between, so hold repair adds
# more buffers than the unit has cells. It gets a sparser floorplan, because at the shared
# utilization the rows filled before hold was met.
PNR_FLOW_sbm_dfi_mux := CORE_UTILIZATION=25

# Outputs that are qualified by a valid output and have no reset, left out of the check that
# control outputs are known after reset
PNR_PAYLOAD_sbm_addr_map := map_dram_addr map_decerr
PNR_PAYLOAD_sbm_axi_port := axi_rid axi_rdata axi_rresp axi_rlast port_rd_access port_wr_access
PNR_PAYLOAD_port_arb_read := arb_lane_payload
PNR_PAYLOAD_port_arb_write := arb_lane_payload
PNR_PAYLOAD_sbm_dfi_mux := dfi_wrdata dfi_wrdata_mask mux_rddata
PNR_PAYLOAD_sbm_regs := apb_prdata
PNR_PAYLOAD_write_queue := wq_view wq_issue wq_raw_resp wq_wbuf_data wq_wbuf_strb wq_rmw_insert
PNR_PAYLOAD_sbm_read_queue := rq_view rq_issue
PNR_PAYLOAD_sbm_read_return_pc := ram_wr_slot ram_wr_data rr_fill_data rr_fill_err rr_rmw_fill

# CHECK AFTER RESET
# The check fails a unit whose control outputs are all known before reset, so these units hold
# at all ones the inputs that let their registers reach the outputs.

# The address map has no reset and no control output, so the check after reset has nothing to test.
PNR_RESET_CHECK_sbm_addr_map := none

# Every output of the tracker is gated by the enable in cfg.
PNR_RESET_ONES_sbm_rh_tracker := cfg

# With empty queue views and no bank open or ready, none of the policy's registers reaches an
# output.
PNR_RESET_ONES_sbm_page_policy := cfg rq_view wq_view timing_bank_ready

# With every phase enabled the burst-half register keeps its value, and only the armed injection
# and the check bits carry it to the outputs.
PNR_RESET_ONES_sbm_ecc_wrdata := ecc_enable pc_wrdata regs_ecc_inject
