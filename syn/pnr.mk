# LAYOUT
# Each run takes one unit or part from synthesis through detailed routing and
# the final report. A unit of up to about 60,000 cells is laid out whole, and
# a larger one through its parts. ib_rst_sync is the only logic of ib_top
# outside its units. PNR_UNLAID lists the units and levels that have no run
# yet, and the report fails on each of them.
PNR_WHOLE = ib_rst_sync ib_ctrl ib_ingress ib_egress ib_axw ib_scn ib_dmp ib_wst ib_stg \
  ib_trn ib_ctn ib_slv
PNR_PARTS = ib_part_fft_stage0 ib_part_fft_stage1 ib_sgr_pe_update ib_sgr_pfmul ib_sgr_rcp \
  ib_sgr_queue ib_sgr_pe_y ib_sgr_pe_stream ib_sgr_pe_scalar ib_sgr_adm ib_tst_adm ib_tst_tbl \
  ib_bwe_mode ib_bwe_out
PNR_UNLAID = ib_sgr ib_sgr_pe ib_fft ib_cal ib_tst ib_afb ib_bwe ib_bwe_sum ib_sfb_engine ib_sfb
PNR_UNITS ?= $(or $(UNIT),$(PNR_WHOLE) $(PNR_PARTS))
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
# in 34 um of M4, and the ring of ib_ctn is 20 such macros read through a
# 4:1 row mux. Each macro gets a 5 um channel on either side and the core is
# sized for 35% utilization. The detailed router's memory grows with the die
# area (about 0.6 MB per um2 on the runs so far), so the core is kept no
# larger than the channels need.
PNR_UTIL_ib_ctn ?= 35
PNR_DENSITY_ib_ctn ?= 0.50
PNR_HALO_ib_ctn ?= 5 2
# ib_wst has 32 such macros. With the default floorplan the router took the
# clock to one macro the long way (387 ps of wire, 920 ps slew at rclk), which
# failed setup and hold at once, so it gets the channels of ib_ctn.
PNR_UTIL_ib_wst ?= 35
PNR_DENSITY_ib_wst ?= 0.50
PNR_HALO_ib_wst ?= 5 2
# With the default density the detailed placement in clock tree synthesis of
# ib_trn found no site for three clock buffers near its 26 macros. A lower
# density leaves room for them without a larger core, which would grow the
# router past the host's memory (19.5 GB at the default).
PNR_DENSITY_ib_trn ?= 0.50

.PHONY: pnr pnr-resume pnr-report

# Every run is tried even when one fails, one at a time because a large run
# takes most of the host's memory. The report then fails for a run without
# results, with negative slack or with DRC errors, and, unless UNIT names one
# run, for every unit of PNR_UNLAID.
pnr:
	-$(MAKE) -k -f $(firstword $(MAKEFILE_LIST)) $(addprefix pnr-unit-,$(PNR_UNITS))
	/usr/bin/python3 syn/pnr_report.py $(PNR_BUILD) $(PNR_UNITS) \
	  $(if $(UNIT),,$(addprefix --unlaid=,$(PNR_UNLAID)))

pnr-unit-%:
	rm -rf $(PNR_BUILD)/$*
	mkdir -p $(PNR_BUILD)/$*
	$(MAKE) -f $(firstword $(MAKEFILE_LIST)) pnr-resume UNIT=$* PNR_STEP=finish

# A run stopped after a flow step (PNR_STEP=grt, say) goes on from there, so
# the detailed router can wait for a host with the memory it needs.
PNR_STEP ?= finish
pnr-resume:
	test -n "$(UNIT)"
	mkdir -p $(PNR_BUILD)/$(UNIT)
	$(PNR_FLOW) $(PNR_STEP)

pnr-report:
	/usr/bin/python3 syn/pnr_report.py $(PNR_BUILD) $(PNR_UNITS)
