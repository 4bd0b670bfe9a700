SYMS ?= 32
BUILD ?= build
SEED ?= 1
VERILATOR ?= verilator
PYTHON ?= python3
JOBS ?= $(shell nproc)
MUTANT_JOBS ?= $(JOBS)
TEST_JOBS ?= 1
# the unit and top-level tests collect line, branch and functional coverage unless COVERAGE=0
COVERAGE ?= 1

export TMPDIR := /tmp

RTL_INC := -Irtl/include
VFLAGS_TB := --binary --timing --assert -j 0 -O1 -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique $(RTL_INC) -CFLAGS -O1
RUNFLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

UNIT_TESTS := $(sort $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/files.f)))))
# longest first: last build time where known, else source size
UNIT_ORDER := $(shell for t in $(UNIT_TESTS); do \
	if [ -f $(BUILD)/unit/$$t/seconds ]; then size=$$(( $$(cat $(BUILD)/unit/$$t/seconds) * 1000000 )); \
	else size=$$(sed -n 's/^-f //p' dv/unit/$$t/files.f | xargs cat dv/unit/$$t/files.f | grep -v '^[-+]' | xargs cat | wc -c); fi; \
	echo "$$size $$t"; done | sort -rn | cut -d' ' -f2)

.PHONY: all ci synth pnr lint elab elab-large test unit unit-tests top-tests coverage mutants formal equiv \
	summary clean help

all: lint elab test

# the CI sequence: lint and elab beside the unit tests, then the top level four runs at a time with the
# proofs beside it, then the coverage and the mutants, with parallelism capped to stay inside 24 GB
ci:
	@mkdir -p $(BUILD)
	@rm -f $(BUILD)/ci_static.rc $(BUILD)/ci_formal.rc
	@( ($(MAKE) --no-print-directory lint && $(MAKE) --no-print-directory elab) >$(BUILD)/ci_static.log 2>&1; \
	  echo $$? >$(BUILD)/ci_static.rc ) & \
	$(MAKE) --no-print-directory unit-tests JOBS=6; \
	( $(MAKE) --no-print-directory formal >$(BUILD)/ci_formal.log 2>&1; echo $$? >$(BUILD)/ci_formal.rc ) & \
	$(MAKE) --no-print-directory top-tests TEST_JOBS=4; \
	$(MAKE) --no-print-directory coverage; coverage=$$?; \
	wait; cat $(BUILD)/ci_static.log $(BUILD)/ci_formal.log; \
	$(MAKE) --no-print-directory mutants MUTANT_JOBS=6; mutants=$$?; \
	static=$$(cat $(BUILD)/ci_static.rc 2>/dev/null); formal=$$(cat $(BUILD)/ci_formal.rc 2>/dev/null); \
	echo "lint and elab: $$([ "$$static" = 0 ] && echo PASS || echo FAIL)"; \
	echo "formal: $$([ "$$formal" = 0 ] && echo PASS || echo FAIL)"; \
	echo "mutants: $$([ $$mutants = 0 ] && echo PASS || echo FAIL)"; \
	echo "coverage: $$([ $$coverage = 0 ] && echo PASS || echo FAIL)"; \
	$(MAKE) --no-print-directory summary; tests=$$?; \
	[ "$$static" = 0 ] && [ "$$formal" = 0 ] && [ $$mutants = 0 ] && [ $$coverage = 0 ] && [ $$tests = 0 ]

help:
	@echo "targets: ci lint elab elab-large test coverage unit T=<name> mutants formal equiv synth pnr clean"

# lint on both builds at once, after a check that every mutant row still names its line
lint:
	@$(PYTHON) dv/mutants/apply.py --check dv/mutants/mutants.tsv
	@$(MAKE) --no-print-directory -j2 lint-32 lint-128

lint-%:
	@bash syn/lint.sh $* $(BUILD)/lint

# structural checks with yosys, unit by unit; the large build needs more memory than CI has, so it has its own target
elab:
	@bash syn/elab.sh 32 $(BUILD)/elab

elab-large:
	@bash syn/elab.sh 128 $(BUILD)/elab

# one unit test
unit:
	@mkdir -p $(BUILD)/unit
	@touch $(BUILD)/unit/started
	+@COVERAGE=$(COVERAGE) bash dv/run_unit.sh $(T) $(BUILD)/unit $(SEED)

# every unit test, sharing the make job slots with the C++ compiles
unit-tests:
	@mkdir -p $(BUILD)/unit
	@rm -f $(BUILD)/unit/results.txt
	@touch $(BUILD)/unit/started
	@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix unit-,$(UNIT_ORDER))

unit-%:
	+@COVERAGE=$(COVERAGE) bash dv/run_unit.sh $* $(BUILD)/unit $(SEED) || true

# a test on another test's model waits for that test, so that it holds no job slot while the model builds
SHARED_MODELS := $(shell sed -n 's/^\([a-z0-9_]*\) \([a-z0-9_]*\).*/\1:\2/p' dv/unit/shared_models.txt)
$(foreach pair,$(SHARED_MODELS),$(eval unit-$(firstword $(subst :, ,$(pair))): unit-$(lastword $(subst :, ,$(pair)))))

top-tests:
	@$(MAKE) -C dv/tb BUILD=$(abspath $(BUILD))/top SYMS=32 COVERAGE=$(COVERAGE) TEST_JOBS=$(TEST_JOBS) run

test: unit-tests top-tests
	@$(MAKE) --no-print-directory summary

summary:
	@$(PYTHON) dv/summary.py $(BUILD)/unit/results.txt $(BUILD)/top/results.txt dv/known_failures.txt

# coverage merged from the data that the last make test left, per unit and per bin
coverage:
	@$(PYTHON) dv/coverage.py --out $(BUILD)/coverage --unit-dir $(BUILD)/unit --unit-tests "$(UNIT_TESTS)" \
	  --unit-off dv/unit/coverage_off.txt \
	  --top-dir $(BUILD)/top/cov --top-tests "$$($(MAKE) -s --no-print-directory -C dv/tb tests)" \
	  --reasons dv/coverage_reasons.txt --bins dv/coverage_bins.txt --macros rtl/macros.f \
	  --known dv/known_failures.txt

# every row of dv/mutants/mutants.tsv against its unit tests
mutants:
	@MUTANT_JOBS=$(MUTANT_JOBS) bash dv/mutants/run.sh $(BUILD)/mutants

# every SymbiYosys proof in dv/formal/jobs.txt, four at a time, failing on any result but a pass
formal:
	@bash dv/formal/run.sh $(BUILD)/formal

# refactored modules against their versions before the refactor, outside CI because the set takes longer than CI allows
EQUIV_MODULES ?= kb_dm_snr kb_cpr_derotate kb_cpr_slip_buf kb_cpr_anchor kb_ea_coef kb_fs_rot kb_cpr_window kb_dm_pack kb_dm_llr kb_ea_pow kb_fs_corr \
	kb_dm_llr_lanes kb_cpr_score kb_cpr_window_slots kb_cpr kb_ic_deskew kb_ic_pol kb_tr_farrow kb_tr_slope kb_fr kb_fr_fine \
	kb_ea_center kb_ea_coef_bins kb_ea_sing
EQUIV_LANES ?= 32
equiv:
	@fail=0; for lanes in $(EQUIV_LANES); do for module in $(EQUIV_MODULES); do \
	  bash dv/equiv/run.sh $$module $$lanes $(BUILD)/equiv || fail=1; done; done; exit $$fail

clean:
	rm -rf $(BUILD)

# layout flow, FLOW_HOME points at the OpenROAD flow
# the flow's own makefile runs serially, because its steps write more files than their rules name
SYN_FLOW = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(abspath $(BUILD))/syn NUM_CORES=$(SYN_CORES)
SYN_CORES ?= 2
SYN_SLACK = run RUN_SCRIPT=$(CURDIR)/syn/slack.tcl
SYN_RUNS = $(abspath $(BUILD))/syn/runs
SYN_MODELS = $(abspath $(BUILD))/syn/models

# make synth: the entries of syn/synth_large.txt, or SYNTH_UNITS with the boxes of BLACK_BOX_MODULES
SYNTH_TABLE ?= syn/synth_large.txt
SYNTH_SYMS ?= 128
SYN_MEMORY_KB ?= 8000000
SYN_TIMEOUT ?= 30m
SYN_JOBS ?= 2

# make pnr: the blocks of syn/layout_small.txt, or PNR_BLOCKS with BLACK_BOX_MODULES
LAYOUT_TABLE ?= syn/layout_small.txt
PNR_MEMORY_KB ?= 8000000
PNR_JOBS ?= 2
# the unit test that each routed block of PNR_BLOCKS runs in Icarus, where one drives it
PNR_TESTS ?= kb_ctl:regmap kb_cordic:cordic kb_ram_1r1w:ram kb_fft:fft kb_dm_llr:dm_llr
# blocks whose lanes are independent, with the parameter that counts them and the number of
# copies of the routed slice that a wider instance in the unit test runs on its lowest lanes
PNR_SLICES ?= kb_dm_llr:LANES:4

# One rule per entry goes into a generated makefile. An entry waits for every
# entry of the modules that it boxes, because it reads their timing models, and
# writes a model of its own when another entry boxes it. A failed entry is
# recorded and the others go on, and the report judges the whole set.
# Arguments: target, command that prints rows "entry boxes settings test"
# (lists joined by commas, "-" for none), size setting of the flow, and
# whether to clear the models of an earlier run.
define SYN_PLAN
	$(if $(4),rm -rf $(SYN_MODELS)/$(1);) mkdir -p $(SYN_RUNS) $(SYN_MODELS)/$(1); \
	$(2) | while read -r entry boxes settings test; do \
	  design=$${entry%%:*}; params=$$(echo "$${entry#$$design}" | sed 's/^://; s/,/ /g'); \
	  nickname=$$($(SYN_FLOW) DESIGN=$$design $(3) -s PARAMS="$$params" $$(echo "$$settings" | sed 's/^-$$//; s/,/ /g') \
	    BLACK_BOX_MODULES="$$(echo "$$boxes" | sed 's/^-$$//; s/,/ /g')" print-DESIGN_NICKNAME | sed -n 's/^DESIGN_NICKNAME: //p'); \
	  echo "$$design|$${nickname:-?}|$$boxes|$$params|$$settings|$$test"; \
	done >$(SYN_RUNS)/$(1).rows; \
	awk -F'|' -v target=$(1) -v runs=$(SYN_RUNS) -v table=$(if $(4),1,0) -v make='$$(MAKE) --no-print-directory -f $(CURDIR)/Makefile' ' \
	  { design[NR] = $$1; nickname[NR] = $$2; boxes[NR] = $$3; params[NR] = $$4; settings[NR] = $$5; test[NR] = $$6; \
	    count = split($$3, list, ","); for (i = 1; i <= count; i++) boxed[list[i]] = 1 } \
	  $$2 == "?" { print "no result name for " $$1 > "/dev/stderr"; failed = 1 } \
	  END { if (failed) exit 1; printf ".PHONY: all"; for (row = 1; row <= NR; row++) printf " %s/%s.%s", runs, nickname[row], target; \
	    printf "\nall:"; for (row = 1; row <= NR; row++) printf " %s/%s.%s", runs, nickname[row], target; print ""; \
	    for (row = 1; row <= NR; row++) { \
	      printf "%s/%s.%s:", runs, nickname[row], target; count = split(boxes[row], list, ","); \
	      for (other = 1; other <= NR; other++) for (i = 1; i <= count; i++) \
	        if (design[other] == list[i] && other != row) printf " %s/%s.%s", runs, nickname[other], target; \
	      printf "\n\t+@%s %s-entry DESIGN_ENTRY=%s ENTRY_NICKNAME=%s ENTRY_PARAMS=\"%s\" ENTRY_BOXES=\"%s\"", \
	        make, target, design[row], nickname[row], params[row], boxes[row] == "-" ? "" : boxes[row]; \
	      printf " ENTRY_SETTINGS=\"%s\" ENTRY_TEST=%s ENTRY_MODEL=%s ENTRY_TABLE=%s\n", settings[row] == "-" ? "" : settings[row], \
	        test[row], design[row] in boxed ? 1 : 0, table } }' \
	  $(SYN_RUNS)/$(1).rows >$(SYN_RUNS)/$(1).mk
endef

# rows of ad hoc entries: SYNTH_UNITS or PNR_BLOCKS, each boxing BLACK_BOX_MODULES except itself,
# and a block of the layout table with the flow settings of its line
ADHOC_ROW = '$(1) $(or $(subst $(space),$(comma),$(strip $(filter-out $(firstword $(subst :, ,$(1))),$(BLACK_BOX_MODULES)))),-) $(or $(3),-) $(or $(2),-)'
space := $(subst ,, )
comma := ,
SYNTH_ROWS = $(if $(SYNTH_UNITS),printf '%s\n' $(foreach unit,$(SYNTH_UNITS),$(call ADHOC_ROW,$(unit))),grep -v '^\s*\#' $(SYNTH_TABLE) | \
	awk 'NF { boxes = $$2; for (i = 3; i <= NF; i++) boxes = boxes "," $$i; print $$1, boxes == "" ? "-" : boxes, "-", "-" }')

# Every entry of the large build is synthesized and timed in a run of its own,
# children first, SYN_JOBS at a time. A run past the memory or time limit is
# stopped, and the report lists it as not finished.
synth:
	@$(call SYN_PLAN,synth,$(SYNTH_ROWS),SYMS=$(SYNTH_SYMS),$(if $(SYNTH_UNITS),,1))
	@$(MAKE) --no-print-directory -f $(SYN_RUNS)/synth.mk -j$(SYN_JOBS) all
	@$(PYTHON) syn/synth_report.py $(if $(SYNTH_UNITS),,--top kb_rx) $(abspath $(BUILD))/syn \
	  $$(awk -F'|' '{print $$1 "=" $$2}' $(SYN_RUNS)/synth.rows)

# the models in reach of an entry: those of the modules that it boxes
ENTRY_BOX_LIST = $(subst $(comma), ,$(ENTRY_BOXES))
ENTRY_MODELS = $(foreach params,$(wildcard $(SYN_MODELS)/$(1)/*.params),$(if $(filter \
	$(firstword $(file <$(params))),$(ENTRY_BOX_LIST)),$(basename $(notdir $(params)))))
ENTRY_MODEL_CELL = $(if $(filter 1,$(ENTRY_MODEL)),$(ENTRY_NICKNAME:_own=))
# with a table every listed box needs a model, so an entry without one stops before synthesis
ENTRY_UNMODELLED = $(if $(filter 1,$(ENTRY_TABLE)),$(filter-out $(foreach params,$(wildcard \
	$(SYN_MODELS)/$(1)/*.params),$(firstword $(file <$(params)))),$(ENTRY_BOX_LIST)))
ENTRY_FLOW = $(SYN_FLOW) DESIGN=$(DESIGN_ENTRY) PARAMS="$(ENTRY_PARAMS)" BLACK_BOX_MODULES="$(ENTRY_BOX_LIST)" \
	BOX_MODELS="$(call ENTRY_MODELS,$(1))" MODEL_DIR=$(SYN_MODELS)/$(1) MODEL_CELL=$(ENTRY_MODEL_CELL)

# A model becomes visible to the parents with its parameters, once its files
# are all written. The parameters are those that the entry sets.
define ENTRY_PUBLISH
	cell=$(ENTRY_MODEL_CELL); models=$(SYN_MODELS)/$(1); \
	if [ -n "$$cell" ] && [ -s $$models/$$cell.lef ] && [ -s $$models/$${cell}_WC.lib ] && [ -s $$models/$${cell}_BC.lib ]; then \
	  echo "$(DESIGN_ENTRY) $$($(call ENTRY_FLOW,$(1)) $(2) -s print-VERILOG_TOP_PARAMS | \
	    sed -n 's/^VERILOG_TOP_PARAMS: //p')" >$$models/$$cell.params; \
	fi
endef

synth-entry:
	@run=$(SYN_RUNS)/$(ENTRY_NICKNAME); \
	$(call ENTRY_FLOW,synth) SYMS=$(SYNTH_SYMS) clean_synth >/dev/null; rm -f $$run.* $(ENTRY_RESULTS)/boxes.txt; \
	echo "synth $(ENTRY_NICKNAME)"; start=$$(date +%s); \
	$(if $(call ENTRY_UNMODELLED,synth),echo "ERROR: no model of $(call ENTRY_UNMODELLED,synth)" >$$run.synth.log; false, \
	( ulimit -v $(SYN_MEMORY_KB); /usr/bin/time -o $$run.peak -f %M \
	  timeout $(SYN_TIMEOUT) $(call ENTRY_FLOW,synth) SYMS=$(SYNTH_SYMS) synth ) >$$run.synth.log 2>&1); \
	echo "$$? $$(( $$(date +%s) - start ))" >$$run.status; \
	( ulimit -v $(SYN_MEMORY_KB); timeout $(SYN_TIMEOUT) \
	  $(call ENTRY_FLOW,synth) SYMS=$(SYNTH_SYMS) STAGE=1_synth $(SYN_SLACK) ) >$$run.slack.log 2>&1; \
	echo "$$?" >$$run.slack.status; \
	$(call ENTRY_PUBLISH,synth,SYMS=$(SYNTH_SYMS))
	@touch $(SYN_RUNS)/$(ENTRY_NICKNAME).synth

# Every block of the small build goes to detailed route in a run of its own,
# children first, PNR_JOBS at a time, each under PNR_MEMORY_KB or the figure
# that its flow settings give. The routed netlist then leaves reset from X in
# Icarus and runs its unit test, and the layout report judges every block.
PNR_ROWS = $(if $(PNR_BLOCKS),printf '%s\n' $(foreach block,$(PNR_BLOCKS),$(call ADHOC_ROW,$(block),$(patsubst \
	$(firstword $(subst :, ,$(block))):%,%,$(filter $(firstword $(subst :, ,$(block))):%,$(PNR_TESTS))),$(filter-out -,$(shell \
	awk '$$2 == "$(block)" { print $$5; exit }' $(LAYOUT_TABLE))))),grep -v '^\s*\#' $(LAYOUT_TABLE) | \
	awk 'NF { print $$2, $$3, $$5, $$4 }')

pnr:
	@$(call SYN_PLAN,pnr,$(PNR_ROWS),SYMS=32,$(if $(PNR_BLOCKS),,1))
	@$(MAKE) --no-print-directory -f $(SYN_RUNS)/pnr.mk -j$(PNR_JOBS) all
	@$(PYTHON) syn/synth_report.py --layout $(abspath $(BUILD))/syn $(if $(PNR_BLOCKS),,--table $(LAYOUT_TABLE))

ENTRY_SETTING_LIST = $(subst $(comma), ,$(ENTRY_SETTINGS))
ENTRY_MEMORY_KB = $(or $(patsubst PNR_MEMORY_KB=%,%,$(filter PNR_MEMORY_KB=%,$(ENTRY_SETTING_LIST))),$(PNR_MEMORY_KB))
ENTRY_SLICE = $(patsubst $(DESIGN_ENTRY):%,--slice=%,$(filter $(DESIGN_ENTRY):%,$(PNR_SLICES)))
ENTRY_RESULTS = $(abspath $(BUILD))/syn/results/asap7/$(ENTRY_NICKNAME)/base

pnr-entry:
	@run=$(SYN_RUNS)/$(ENTRY_NICKNAME); rm -f $$run.pnr.* $$run.checks $$run.modules $(ENTRY_RESULTS)/boxes.txt; \
	echo "pnr $(ENTRY_NICKNAME)"; \
	$(if $(call ENTRY_UNMODELLED,pnr),echo "ERROR: no model of $(call ENTRY_UNMODELLED,pnr)" >$$run.pnr.flow.log; false, \
	( ulimit -v $(ENTRY_MEMORY_KB); $(call ENTRY_FLOW,pnr) SYMS=32 $(ENTRY_SETTING_LIST) ) >$$run.pnr.flow.log 2>&1); \
	echo "flow $$?" >$$run.checks; \
	( ulimit -v $(ENTRY_MEMORY_KB); $(call ENTRY_FLOW,pnr) SYMS=32 $(ENTRY_SETTING_LIST) $(SYN_SLACK) ) >$$run.pnr.log 2>&1; \
	awk '/^attribute .blackbox/ { box = 1 } /^module / { if (!box) { sub(/^module \\/, ""); sub(/\$$.*/, ""); print } box = 0 }' \
	  $(ENTRY_RESULTS)/1_1_yosys_canonicalize.rtlil | sort -u >$$run.modules; \
	netlists="$(foreach cell,$(call ENTRY_MODELS,pnr),$(SYN_MODELS)/pnr/$(cell).v)"; \
	BOX_NETLISTS="$$netlists" $(PYTHON) syn/reset_x.py $(ENTRY_RESULTS)/6_final.v $(DESIGN_ENTRY) \
	  $(BUILD)/reset_x/$(ENTRY_NICKNAME) >$$run.reset_x.log 2>&1; \
	echo "reset_x $$?" >>$$run.checks; \
	if [ "$(ENTRY_TEST)" != - ]; then \
	  top_params=$$($(call ENTRY_FLOW,pnr) SYMS=32 -s print-VERILOG_TOP_PARAMS | \
	    sed -n 's/^VERILOG_TOP_PARAMS: //p' | awk '{for (i = 1; i < NF; i += 2) printf "%s=%s ", $$i, $$(i + 1)}'); \
	  BOX_NETLISTS="$$netlists" $(PYTHON) syn/netlist_unit.py $(ENTRY_RESULTS)/6_final.v $(DESIGN_ENTRY) $(ENTRY_TEST) \
	    $(BUILD)/netlist_unit/$(ENTRY_NICKNAME) $(ENTRY_SLICE) $$top_params >$$run.netlist_unit.log 2>&1; \
	  echo "netlist_unit $$?" >>$$run.checks; \
	fi; \
	$(call ENTRY_PUBLISH,pnr,SYMS=32); \
	cell=$(ENTRY_MODEL_CELL); if [ -n "$$cell" ] && [ -f $(SYN_MODELS)/pnr/$$cell.params ]; then \
	  sed 's/^module $(DESIGN_ENTRY)\b/module '$$cell'/' $(ENTRY_RESULTS)/6_final.v >$(SYN_MODELS)/pnr/$$cell.v; fi
	@touch $(SYN_RUNS)/$(ENTRY_NICKNAME).pnr
