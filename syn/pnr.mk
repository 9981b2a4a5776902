# LAYOUT
# One unit from synthesis through detailed routing and the final report.
PNR_BUILD ?= $(abspath $(BUILD))/pnr
# Two runs share the build host.
PNR_CORES ?= 4
PNR_FLOW = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  IB_ROOT=$(CURDIR) IB_UNIT=$(UNIT) IB_BLACKBOXES= IB_TIME_RESET=1 \
  NUM_CORES=$(PNR_CORES) WORK_HOME=$(PNR_BUILD)/$(UNIT) \
  $(if $(PNR_UTIL_$(UNIT)),CORE_UTILIZATION=$(PNR_UTIL_$(UNIT))) \
  $(if $(PNR_DENSITY_$(UNIT)),PLACE_DENSITY=$(PNR_DENSITY_$(UNIT)))

.PHONY: pnr pnr-report

pnr:
	test -n "$(UNIT)"
	rm -rf $(PNR_BUILD)/$(UNIT)
	mkdir -p $(PNR_BUILD)/$(UNIT)
	$(PNR_FLOW) finish
	$(MAKE) -f $(firstword $(MAKEFILE_LIST)) pnr-report UNIT=$(UNIT)

pnr-report:
	/usr/bin/python3 syn/pnr_report.py $(PNR_BUILD) $(UNIT)
