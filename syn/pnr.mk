# LAYOUT
# One unit from synthesis through detailed routing and the final report.
PNR_BUILD ?= $(abspath $(BUILD))/pnr
# Two runs share the build host.
PNR_CORES ?= 4
PNR_FLOW = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  IB_ROOT=$(CURDIR) IB_UNIT=$(UNIT) IB_BLACKBOXES= IB_TIME_RESET=1 \
  NUM_CORES=$(PNR_CORES) WORK_HOME=$(PNR_BUILD)/$(UNIT) \
  $(if $(PNR_UTIL_$(UNIT)),CORE_UTILIZATION=$(PNR_UTIL_$(UNIT))) \
  $(if $(PNR_DENSITY_$(UNIT)),PLACE_DENSITY=$(PNR_DENSITY_$(UNIT))) \
  $(if $(PNR_HALO_$(UNIT)),MACRO_PLACE_HALO="$(PNR_HALO_$(UNIT))")

# FLOORPLANS
# Every signal pin of a register-file macro sits on its left edge, 210 pins
# in 34 um of M4. The ring of ib_ctn is 20 such macros read through a 4:1
# row mux, so each macro gets an 8 um channel on its pin side and the core
# is sized for half the usual utilization. With the default floorplan the
# detailed router was still 2,419 violations short after its second pass.
PNR_UTIL_ib_ctn ?= 20
PNR_DENSITY_ib_ctn ?= 0.45
PNR_HALO_ib_ctn ?= 8 3

.PHONY: pnr pnr-report

pnr:
	test -n "$(UNIT)"
	rm -rf $(PNR_BUILD)/$(UNIT)
	mkdir -p $(PNR_BUILD)/$(UNIT)
	$(PNR_FLOW) finish
	$(MAKE) -f $(firstword $(MAKEFILE_LIST)) pnr-report UNIT=$(UNIT)

pnr-report:
	/usr/bin/python3 syn/pnr_report.py $(PNR_BUILD) $(UNIT)
