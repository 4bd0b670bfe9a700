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
EQUIV_MODULES ?= kb_dm_snr kb_cpr_derotate kb_cpr_slip_buf kb_cpr_anchor kb_ea_coef kb_fs_rot kb_cpr_window kb_dm_pack kb_dm_llr kb_ea_pow kb_fs_corr
EQUIV_LANES ?= 32
equiv:
	@fail=0; for lanes in $(EQUIV_LANES); do for module in $(EQUIV_MODULES); do \
	  bash dv/equiv/run.sh $$module $$lanes $(BUILD)/equiv || fail=1; done; done; exit $$fail

clean:
	rm -rf $(BUILD)

# layout flow, FLOW_HOME points at the OpenROAD flow
SYN_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(abspath $(BUILD))/syn NUM_CORES=$(SYN_CORES)
SYN_CORES ?= 2
SYN_SLACK = run RUN_SCRIPT=$(CURDIR)/syn/slack.tcl
SYNTH_UNITS ?= kb_ctl kb_dm kb_ic kb_tr kb_fs kb_fr kb_cd kb_eq kb_cpr kb_ea
SYNTH_SYMS ?= 128
SYN_MEMORY_KB ?= 8000000
SYN_TIMEOUT ?= 30m
SYN_RUNS = $(abspath $(BUILD))/syn/runs
PNR_BLOCKS ?= kb_ctl kb_cordic
# the unit test that each routed block runs in Icarus, where one drives it
PNR_TESTS ?= kb_ctl:regmap kb_cordic:cordic kb_ram_1r1w:ram kb_fft:fft kb_dm_llr:dm_llr
# blocks whose lanes are independent, with the parameter that counts them and the number of
# copies of the routed slice that a wider instance in the unit test runs on its lowest lanes
PNR_SLICES ?= kb_dm_llr:LANES:4

# Each unit of the large build is synthesized and timed on its own, because the
# whole receiver does not fit one run. A unit past the memory or time limit is
# stopped, and the report lists it as not finished.
synth:
	@mkdir -p $(SYN_RUNS)
	@runs=""; for unit in $(SYNTH_UNITS); do \
	  design=$${unit%%:*}; params=$$(echo "$${unit#$$design}" | sed 's/^://; s/,/ /g'); \
	  flow="$(SYN_FLOW) DESIGN=$$design SYMS=$(SYNTH_SYMS)"; \
	  nickname=$$($$flow -s PARAMS="$$params" print-DESIGN_NICKNAME | sed -n 's/^DESIGN_NICKNAME: //p'); \
	  run=$(SYN_RUNS)/$$nickname; runs="$$runs $$design=$$nickname"; \
	  $$flow PARAMS="$$params" clean_synth >/dev/null; rm -f $$run.*; \
	  echo "synth $$nickname"; start=$$(date +%s); \
	  ( ulimit -v $(SYN_MEMORY_KB); /usr/bin/time -o $$run.peak -f %M \
	    timeout $(SYN_TIMEOUT) $$flow PARAMS="$$params" synth ) >$$run.synth.log 2>&1; \
	  echo "$$? $$(( $$(date +%s) - start ))" >$$run.status; \
	  ( ulimit -v $(SYN_MEMORY_KB); timeout $(SYN_TIMEOUT) \
	    $$flow PARAMS="$$params" STAGE=1_synth $(SYN_SLACK) ) >$$run.slack.log 2>&1; \
	  echo "$$?" >$$run.slack.status; \
	done; \
	$(PYTHON) syn/synth_report.py $(abspath $(BUILD))/syn $$runs

# each block to detailed route at the small build, then the layout report and the routed
# netlist in Icarus, from X through reset and through its unit test; an entry takes parameters
# as in SYNTH_UNITS
pnr:
	@mkdir -p $(SYN_RUNS)
	@status=0; nicknames=""; for block in $(PNR_BLOCKS); do \
	  design=$${block%%:*}; params=$$(echo "$${block#$$design}" | sed 's/^://; s/,/ /g'); \
	  flow="$(SYN_FLOW) DESIGN=$$design SYMS=32"; \
	  nickname=$$($$flow -s PARAMS="$$params" print-DESIGN_NICKNAME | sed -n 's/^DESIGN_NICKNAME: //p'); \
	  nicknames="$$nicknames $$nickname"; \
	  $$flow PARAMS="$$params" || { status=1; continue; }; \
	  $$flow PARAMS="$$params" $(SYN_SLACK) >$(SYN_RUNS)/$$nickname.pnr.log 2>&1; \
	  netlist=$(abspath $(BUILD))/syn/results/asap7/$$nickname/base/6_final.v; \
	  $(PYTHON) syn/reset_x.py $$netlist $$design $(BUILD)/reset_x/$$nickname || status=1; \
	  test=$$(echo " $(PNR_TESTS) " | sed -n "s/.* $$design:\([a-z0-9_]*\) .*/\1/p"); \
	  if [ -n "$$test" ]; then \
	    top_params=$$($$flow -s PARAMS="$$params" print-VERILOG_TOP_PARAMS | \
	      sed -n 's/^VERILOG_TOP_PARAMS: //p' | awk '{for (i = 1; i < NF; i += 2) printf "%s=%s ", $$i, $$(i + 1)}'); \
	    slice=$$(echo " $(PNR_SLICES) " | sed -n "s/.* $$design:\([A-Z0-9_]*:[0-9]*\) .*/--slice=\1/p"); \
	    $(PYTHON) syn/netlist_unit.py $$netlist $$design $$test $(BUILD)/netlist_unit/$$nickname \
	      $$slice $$top_params || status=1; \
	  fi; \
	done; \
	$(PYTHON) syn/synth_report.py --layout $(abspath $(BUILD))/syn $$nicknames || status=1; \
	exit $$status
