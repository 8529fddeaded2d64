# Units timed alone and laid out one by one, all from syn/sbm_unit.sdc and syn/config.mk
UNIT ?= sbm_bank_timing
PNR_UNITS ?= sbm_bank_timing sbm_refresh sbm_page_policy sbm_read_queue sbm_write_queue \
             sbm_scheduler sbm_axi_port sbm_read_return sbm_regs sbm_init_power sbm_dfi_mux

SYNTH_UNIT_CMD = $(GATESYN) tools/synth.tcl $(UNIT) $(RTL_F) syn/sbm_unit.sdc $(BUILD)/synth/$(UNIT)
PNR_CMD = status=0; for unit in $(PNR_UNITS); do \
  sh tools/pnr.sh $$unit $(BUILD)/pnr/$$unit || status=1; done; exit $$status
