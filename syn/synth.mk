# SYNTHESIS
# Units are synthesized one at a time, because the whole block is too large
# for one run on a build host. The eight synthesis engines alone exceed that
# size, so ib_sfb is run with its engines as black boxes and one engine is
# run on its own.
FLOW_HOME ?= /opt/orfs/flow
SYN_UNITS ?= ib_rst_sync ib_ctrl ib_ingress ib_fft ib_cal ib_ctn ib_afb ib_bwe ib_wst ib_sfb \
  ib_sfb_engine ib_egress ib_trn ib_tst ib_sgr ib_sgr_pe ib_slv ib_stg ib_axw ib_scn \
  ib_dmp
SYN_BUILD ?= $(abspath $(BUILD))/syn
SYN_BLACKBOXES_ib_sfb = ib_sfb_engine
# The flat run of ib_sgr did not finish in 50 minutes, and the slang frontend
# gives every PE a module of its own, so keeping the hierarchy maps each PE
# again. The array is run with its PEs as black boxes, and one PE on its own.
SYN_BLACKBOXES_ib_sgr = ib_sgr_pe
syn_empty :=
syn_space := $(syn_empty) $(syn_empty)

.PHONY: synth synth-ram-check $(addprefix synth-,$(SYN_UNITS))

# Every unit is tried even when one fails, and the summary then fails for a
# unit without results or with negative slack.
synth: synth-ram-check
	-$(MAKE) -k -f $(firstword $(MAKEFILE_LIST)) $(addprefix synth-,$(SYN_UNITS))
	/usr/bin/python3 syn/summary.py $(SYN_BUILD) $(SYN_UNITS)

# OpenROAD needs a LEF view of every instance, so the black boxes are cut
# from the copy of the netlist that is timed. Paths through them go untimed.
# The flow tracks only the files it is given, not the modules found in rtl/,
# so every run starts from an empty folder.
$(addprefix synth-,$(SYN_UNITS)): synth-%:
	rm -rf $(SYN_BUILD)/$*
	mkdir -p $(SYN_BUILD)/$*
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  IB_ROOT=$(CURDIR) IB_UNIT=$* IB_BLACKBOXES="$(SYN_BLACKBOXES_$*)" \
	  WORK_HOME=$(SYN_BUILD)/$* $(SYN_BUILD)/$*/results/asap7/$*/base/1_2_yosys.v
	awk -v cut='^ *($(subst $(syn_space),|,$(or $(SYN_BLACKBOXES_$*),-)))( |$$)' \
	  '$$0 ~ cut {skip = 1} !skip {print} skip && /^ *\);/ {skip = 0}' \
	  $(SYN_BUILD)/$*/results/asap7/$*/base/1_2_yosys.v > $(SYN_BUILD)/$*/netlist.v
	FLOW_HOME=$(FLOW_HOME) IB_ROOT=$(CURDIR) IB_UNIT=$* NETLIST=$(SYN_BUILD)/$*/netlist.v \
	  openroad -no_init -exit syn/sta.tcl > $(SYN_BUILD)/$*/sta.log

# MACRO TILING CHECK
# The macro-built RAM wrappers run random traffic against a reference, with
# our own models of the macros.
synth-ram-check:
	mkdir -p $(SYN_BUILD)
	verilator --binary --timing -Wall +define+IB_ASAP7_MACROS -y rtl -y syn/model \
	  -y syn/tb syn/tb/tb_ram_macro.sv --top-module tb_ram_macro \
	  -Mdir $(SYN_BUILD)/ram_check
	$(SYN_BUILD)/ram_check/Vtb_ram_macro | tee $(SYN_BUILD)/ram_check.log
	grep -q "TEST PASSED" $(SYN_BUILD)/ram_check.log

# PARTS
# A unit too large for one layout is counted part by part. Yosys keeps every
# submodule above 1,000 gate equivalents and the tree of counts is printed.
# Where a child is a black box every submodule is kept, because the size
# threshold fails on a black box, which has no cost.
SYN_PART_BLACKBOXES_ib_sgr = ib_sgr_pe
SYN_PART_BLACKBOXES_ib_sfb = ib_sfb_engine
SYN_PART_BLACKBOXES_ib_sfb_engine = ib_fft
SYN_PART_BLACKBOXES_ib_afb = ib_afb_lane
SYN_PART_BLACKBOXES_ib_bwe = ib_bwe_sum

synth-parts-%:
	rm -rf $(SYN_BUILD)/parts/$*
	mkdir -p $(SYN_BUILD)/parts/$*
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  IB_ROOT=$(CURDIR) IB_UNIT=$* IB_BLACKBOXES="$(SYN_PART_BLACKBOXES_$*)" \
	  SYNTH_HIERARCHICAL=1 $(if $(SYN_PART_BLACKBOXES_$*),SYNTH_MINIMUM_KEEP_SIZE=) \
	  WORK_HOME=$(SYN_BUILD)/parts/$* $(SYN_BUILD)/parts/$*/results/asap7/$*/base/1_2_yosys.v
	awk '/=== design hierarchy ===/ {on = 1; next} on && seen && /^$$/ {exit} \
	  on && /^ +[0-9]/ {seen = 1; print}' \
	  $(SYN_BUILD)/parts/$*/reports/asap7/$*/base/synth_stat.txt
