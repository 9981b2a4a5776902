# Ibarra-MVDR build and check targets.

PYTHON ?= .venv/bin/python
BUILD ?= build
TOP_F := rtl/ib_top.f
CHK_F := rtl/ib_chk.f
export TMPDIR := /tmp

.PHONY: all ci venv lint test regress sweep sweep-coverage queue-bound elab model-test study study-sgr study-slv study-loop study-range mutants formal formal-known coverage clean

all: ci

ci: lint test coverage model-test elab mutants formal-ci

venv: $(PYTHON)

$(PYTHON):
	/usr/bin/python3 -m venv .venv
	.venv/bin/pip install --no-cache-dir -q -r dv/requirements.txt

# LINT
lint:
	verilator --lint-only -Wall --top-module ib_top rtl/lint.vlt -f $(TOP_F)
	slang --top ib_top -Werror -f $(TOP_F)
	verilator --lint-only -Wall --top-module ib_top rtl/lint.vlt -f $(TOP_F) -f $(CHK_F)

# SIMULATION
# Tests run on the coverage build, so the coverage gate costs only the report.
test: $(PYTHON)
	$(PYTHON) dv/run.py --coverage --python $(PYTHON) --build $(BUILD)/tests

# Top-level runs of COUNT newly drawn seeds, two at a time
COUNT ?= 4
regress: $(PYTHON)
	$(PYTHON) dv/regress.py --count $(COUNT) --python $(PYTHON) --build $(BUILD)/tests

# Every legal mode at full rate apart from the slice in top_sweep_ci, and the
# long periods, R above 1 and training modes that the smallest P never gives
sweep: $(PYTHON)
	$(PYTHON) dv/top/sweep.py run --python $(PYTHON) --build $(BUILD)/sweep -j 2

# The sweep on the coverage build next to the CI suite, so the merge can check
# every legal mode bin
sweep-coverage: test
	$(PYTHON) dv/top/sweep.py run --coverage --python $(PYTHON) --build $(BUILD)/tests -j 2
	$(PYTHON) dv/coverage.py $(BUILD)/tests --sweep

# Engine input queue: steady fill, every pair, the bound over every mode
# sequence and a search of random chains, about 8 minutes
queue-bound:
	/usr/bin/python3 dv/unit/bwe/front_model.py --changes --jobs 4
	/usr/bin/python3 dv/unit/bwe/front_model.py --bound
	/usr/bin/python3 dv/unit/bwe/front_model.py --search 60000 --jobs 4

coverage: test
	$(PYTHON) dv/coverage.py $(BUILD)/tests

# Every row of the table; the equivalent rows are settled by the equivalence
# check or by their proofs in formal-ci.
mutants: $(PYTHON)
	$(PYTHON) dv/mutants.py run --python $(PYTHON) --build $(BUILD)/mutants

study: $(PYTHON)
	$(PYTHON) dv/model/study.py --cache $(BUILD)/study

study-sgr: $(PYTHON)
	$(PYTHON) dv/model/study_sgr.py

study-slv: $(PYTHON)
	$(PYTHON) dv/model/study_slv.py

study-loop: $(PYTHON)
	$(PYTHON) dv/model/study_loop.py

# Ranges of the adaptive core over the required scenes, about 25 minutes
study-range: $(PYTHON)
	$(PYTHON) dv/model/study_range.py --jobs 3

model-test: $(PYTHON)
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/model

# FORMAL
# Bounded proofs state their depth in their names; an undecided run fails.
PROOFS := conserve_order_bmc48 conserve_cover48 conserve_data_bmc36 \
  sgr_hazard_bmc64 sgr_retire_bmc72 sgr_cover50 \
  commit_bank_bmc32 commit_write_bmc24 commit_lock_bmc32 commit_flip_bmc32 commit_cover24 \
  solve_retire_bmc72 solve_order_prove solve_cover64 slv_gap_bmc48 refresh_cover208 \
  sched_step_prove slv_step_prove slv_scan_step_prove \
  stg_latency_prove ctrl_set_prove wst_bound_prove sgr_take3_prove scn_idle_prove \
  mutant_m095_wr_prove mutant_m165_bmc1 mutant_m084_prove mutant_m205_sgr_prove \
  mutant_m058_prove mutant_m058_ctrl_prove mutant_m265_prove mutant_m212_prove mutant_m216_prove \
  mutant_m130_prove mutant_m133_prove mutant_m134_bmc1 mutant_m144_bmc1 mutant_m184_prove \
  mutant_m252_prove mutant_m256_prove mutant_m180_bmc12 \
  mutant_m233_prove \
  mutant_m088_prove mutant_m196_prove mutant_m209_prove mutant_m281_prove mutant_m301_prove \
  mutant_m111_prove mutant_m171_prove mutant_m187_prove mutant_m197_prove mutant_m198_prove \
  mutant_m261_prove mutant_m261_ctrl_prove mutant_m273_prove \
  mutant_m089_prove mutant_m090_prove mutant_m091_prove mutant_m162_prove mutant_m164_prove \
  mutant_m283_prove mutant_m44_prove mutant_m093_prove mutant_m292_prove mutant_m213_prove
# Known failing proofs (undecided or refuted), listed in doc/known_issues.rst
PROOFS_KNOWN := slv_cover140 scn_credit_bmc16 trn_drain_bmc12

# Proofs of PROOFS that finish within FORMAL_BUDGET seconds each on a loaded
# host run in CI, three at a time, and a run over the budget fails.
FORMAL_BUDGET := 600
# Longest first, so the last proofs to start are the short ones.
PROOFS_CI := refresh_cover208 slv_scan_step_prove mutant_m180_bmc12 solve_cover64 slv_step_prove \
  conserve_order_bmc48 commit_write_bmc24 \
  commit_lock_bmc32 \
  commit_bank_bmc32 sgr_cover50 slv_gap_bmc48 commit_flip_bmc32 conserve_cover48 commit_cover24 \
  solve_retire_bmc72 sched_step_prove \
  stg_latency_prove ctrl_set_prove wst_bound_prove sgr_take3_prove scn_idle_prove \
  mutant_m095_wr_prove mutant_m165_bmc1 mutant_m084_prove mutant_m205_sgr_prove \
  mutant_m058_prove mutant_m058_ctrl_prove mutant_m265_prove mutant_m212_prove mutant_m216_prove \
  mutant_m130_prove mutant_m133_prove mutant_m134_bmc1 mutant_m144_bmc1 mutant_m184_prove \
  mutant_m252_prove mutant_m256_prove \
  mutant_m233_prove \
  mutant_m088_prove mutant_m196_prove mutant_m209_prove mutant_m281_prove mutant_m301_prove \
  mutant_m111_prove mutant_m171_prove mutant_m187_prove mutant_m197_prove mutant_m198_prove \
  mutant_m261_prove mutant_m261_ctrl_prove mutant_m273_prove \
  mutant_m089_prove mutant_m090_prove mutant_m091_prove mutant_m162_prove mutant_m164_prove \
  mutant_m283_prove mutant_m44_prove mutant_m093_prove mutant_m292_prove mutant_m213_prove

.PHONY: formal-ci

formal: $(addprefix $(BUILD)/formal/,$(addsuffix /PASS,$(PROOFS)))

formal-known: $(addprefix $(BUILD)/formal/,$(addsuffix /PASS,$(PROOFS_KNOWN)))

formal-ci:
	$(MAKE) -j3 FORMAL_TIMEOUT=$(FORMAL_BUDGET) \
	  $(addprefix $(BUILD)/formal/,$(addsuffix /PASS,$(PROOFS_CI)))

$(BUILD)/formal/%/PASS: formal/%.sby $(wildcard formal/*_fv.sv) $(TOP_F) $(wildcard formal/*.py formal/*.ys formal/*.v) dv/mutants.tsv
	mkdir -p $(BUILD)/formal
	cd formal && $(if $(FORMAL_TIMEOUT),timeout -k 30 $(FORMAL_TIMEOUT) )sby -f -d $(abspath $(BUILD))/formal/$* $*.sby

# ELABORATION
elab:
	mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/elab.log -c syn/elab.tcl

clean:
	rm -rf $(BUILD)

include syn/synth.mk
include syn/pnr.mk
include syn/gate.mk
