# GATE-LEVEL RUNS
# Synthesized netlists run with the platform's cell models. ib_ctrl replaces
# its RTL in one top-level test, and every unit in GATE_UNITS starts from X in
# Icarus to show that reset leaves every control output known.
GATE_BUILD ?= $(abspath $(BUILD))/gate
GATE_TEST ?= top_axi_err top_refresh_regs top_train_regs
GATE_UNITS := ib_ctrl ib_ingress ib_axw ib_egress ib_scn ib_dmp ib_wst ib_stg ib_trn ib_ctn \
  ib_slv
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v))
GATE_MODELS = $(GATE_CELLS) $(GATE_CELL_DIR)/empty.v
# Verilator takes the library's flops from dv/gate/asap7_dff_nba.v, because it
# updates the sequential primitives of the library in the active region, which
# at zero delay lets a flop's new value through the next flop in the same clock.
GATE_VERILATOR_MODELS = $(filter-out %_SEQ_RVT_TT_220101.v,$(GATE_CELLS)) \
  $(GATE_CELL_DIR)/empty.v dv/gate/asap7_dff_nba.v
GATE_PACKAGES = rtl/ib_pkg.sv rtl/ib_axw_pkg.sv $(GATE_BUILD)/ib_sgr_pkg.sv
gate_netlist = $(SYN_BUILD)/$(1)/results/asap7/$(1)/base/1_2_yosys.v

.PHONY: gate gate-top $(addprefix gate-reset-,$(GATE_UNITS))

gate: gate-top $(addprefix gate-reset-,$(GATE_UNITS))

# The RTL of ib_ctrl and its checker leave the build, and the cover points
# that read its internals are compiled out (IB_GATE_CTRL).
gate-top: synth-ib_ctrl $(PYTHON)
	test -n "$(GATE_CELLS)"
	$(PYTHON) dv/run.py $(GATE_TEST) -j 1 --python $(PYTHON) --build $(GATE_BUILD)/tests \
	  --drop '/rtl/(chk/)?ib_ctrl[a-z_]*\.sv$$' --add $(call gate_netlist,ib_ctrl) \
	  $(addprefix --add ,$(GATE_VERILATOR_MODELS)) --vflag=+define+IB_GATE_CTRL

# Icarus does not read a struct literal with member names, so the training
# package is copied with its one such literal written as a concatenation.
$(GATE_BUILD)/ib_sgr_pkg.sv: rtl/ib_sgr_pkg.sv
	mkdir -p $(GATE_BUILD)
	sed -e "s/'{exp: \(PFX_W'(ONE_EXP)\), man: \(.*\)};/{\1, \2};/" $< > $@
	! grep -q "'{ *[a-z_]*:" $@

# The netlists keep the RAM macros as black boxes, and Icarus takes our own
# models of them from syn/model.
$(addprefix gate-reset-,$(GATE_UNITS)): gate-reset-%: synth-% $(GATE_BUILD)/ib_sgr_pkg.sv
	test -n "$(GATE_CELLS)"
	mkdir -p $(GATE_BUILD)
	iverilog -g2012 -o $(GATE_BUILD)/$*_reset.vvp $(GATE_PACKAGES) dv/gate/tb_gate_$(*:ib_%=%).sv \
	  $(call gate_netlist,$*) $(GATE_MODELS) -y syn/model -Y .sv > $(GATE_BUILD)/$*_reset.build.log 2>&1
	vvp -n $(GATE_BUILD)/$*_reset.vvp | tee $(GATE_BUILD)/$*_reset.log
	grep -q "TEST PASSED" $(GATE_BUILD)/$*_reset.log
	! grep -q "TEST FAILED" $(GATE_BUILD)/$*_reset.log
