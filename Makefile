SYMS ?= 32
BUILD ?= build
SEED ?= 1
VERILATOR ?= verilator
PYTHON ?= python3
JOBS ?= $(shell nproc)

export TMPDIR := /tmp

RTL_INC := -Irtl/include
VFLAGS_TB := --binary --timing --assert -j 0 -O1 -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique $(RTL_INC) -CFLAGS -O1
RUNFLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

UNIT_TESTS := $(sort $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/files.f)))))

.PHONY: all lint elab test unit unit-tests top-tests clean help

all: lint elab test

help:
	@echo "targets: lint elab test unit T=<name> clean"

# lint on both builds
lint:
	@bash syn/lint.sh 32 $(BUILD)/lint
	@bash syn/lint.sh 128 $(BUILD)/lint

# structural checks with yosys on both builds
elab:
	@bash syn/elab.sh 32 $(BUILD)/elab
	@bash syn/elab.sh 128 $(BUILD)/elab

# one unit test
unit:
	@bash dv/run_unit.sh $(T) $(BUILD)/unit $(SEED)

unit-tests:
	@mkdir -p $(BUILD)/unit
	@rm -f $(BUILD)/unit/results.txt
	@printf '%s\n' $(UNIT_TESTS) | VERILATOR_JOBS=2 xargs -P $(JOBS) -I{} \
		sh -c 'bash dv/run_unit.sh {} $(BUILD)/unit $(SEED) || true'

top-tests:
	@$(MAKE) -C dv/tb BUILD=$(abspath $(BUILD))/top SYMS=32 run

test: unit-tests top-tests
	@$(PYTHON) dv/summary.py $(BUILD)/unit/results.txt $(BUILD)/top/results.txt dv/known_failures.txt

clean:
	rm -rf $(BUILD)
