# Layout of the units in PNR_UNITS, all from syn/sbm_unit.sdc and syn/config.mk
include syn/units.mk

PNR_CORES ?= 4

PNR_CMD = status=0; \
  $(foreach unit,$(PNR_UNITS),PNR_CORES=$(PNR_CORES) PNR_PAYLOAD="$(PNR_PAYLOAD_$(unit))" \
    PNR_RESET_ONES="$(PNR_RESET_ONES_$(unit))" PNR_RESET_CHECK="$(PNR_RESET_CHECK_$(unit))" \
    PNR_FLOW="$(PNR_FLOW_$(unit))" sh tools/pnr.sh $(or $(PNR_MODULE_$(unit)),$(unit)) \
    $(BUILD)/pnr/$(unit) $(PNR_PARAMS_$(unit)) || status=1;) \
  sh tools/pnr_summary.sh $(BUILD)/pnr $(PNR_UNITS); exit $$status
