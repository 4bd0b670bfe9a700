ROOT := $(abspath ../..)
BUILD ?= $(ROOT)/build/tb
SYMS ?= 32
SEED ?= 1
PCLK_PS ?= 9973
VERILATOR ?= verilator
PYTHON ?= python3
CXX ?= g++
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 900
TEST_JOBS ?= 1

export TMPDIR := /tmp

CASES := $(ROOT)/dv/tests/cases
TB := $(ROOT)/dv/tb
MODEL := $(ROOT)/dv/model
GEN := $(BUILD)/gen
OBJ := $(BUILD)/obj
BIN := $(OBJ)/kb_rx_tb

ifeq ($(SYMS),32)
RTL_LIST := $(wildcard $(ROOT)/rtl/kb_rx_small.f)
else
RTL_LIST := $(wildcard $(ROOT)/rtl/kb_rx_large.f)
endif
RTL_SRC = $(if $(RTL_LIST),-f $(RTL_LIST),$(shell find $(ROOT)/rtl -name '*.v' | sort))

# unit comparison
COMPARE_SRC := $(wildcard $(TB)/compare_front.cpp $(MODEL)/rx_front.cpp $(TB)/compare_back.cpp $(MODEL)/rx_back.cpp)
PROBE_SV := $(wildcard $(ROOT)/dv/checkers/kb_rx_probe_front.sv $(ROOT)/dv/checkers/kb_rx_probe_back.sv \
	$(ROOT)/dv/checkers/kb_ea_probe.sv $(ROOT)/dv/checkers/kb_ea_pow_probe.sv)

# invariants of the slip buffer and of the lock blocks of the phase search
CHECK_SV := $(ROOT)/dv/checkers/kb_cpr_slip_checker.sv

# line, branch and functional coverage of the same runs, read by make coverage
COVERAGE ?= 1
ifeq ($(COVERAGE),1)
COV_FLAGS := --coverage-line --coverage-user
COV_SV := $(ROOT)/dv/checkers/kb_rx_cov.sv
endif

TB_SRC := $(TB)/main.cpp $(TB)/tests.cpp $(TB)/bench.cpp $(TB)/sim.cpp $(TB)/channel.cpp \
	$(TB)/decoder.cpp $(TB)/slips.cpp $(TB)/snr_trace.cpp $(MODEL)/kb_model.cpp $(MODEL)/kb_regfile.cpp $(COMPARE_SRC)
CXXFLAGS_TB := -std=c++17 -DKB_SYMS=$(SYMS) -I$(MODEL) -I$(TB) -I$(GEN)
# build the one-time code of the generated model without optimization
VL_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
LARGE_CXX ?= clang++-14
LARGE_JOBS ?= 3
LARGE_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# name:function:case[:pclk period in ps], case file in dv/tests/cases, empty for none
TESTS := apb_reset:apb_reset: apb_rw:apb_rw: apb_commit:apb_commit: apb_irq:apb_irq: \
	apb_commit_fast:apb_commit::1999 apb_irq_fast:apb_irq::1999 \
	reg_rules:reg_rules: reg_fields:reg_fields: reg_monitors:reg_monitors: \
	reset_ports:reset_ports:traffic reset_dr5:reset_dr5: \
	acq_qpsk:acq_qpsk:acq_qpsk reset_core:reset_core:traffic reset_reg:reset_reg:traffic \
	underrun:underrun:traffic track_observe:track_observe:observe \
	ladder_a:ladder:ladder_a ladder_b:ladder:ladder_b track_rde:ladder:track_rde \
	gain_max:ladder:gain_max rate_max:ladder:rate_max dd_loop:dd_loop:dd_loop \
	tr_delay:tr_delay:traffic tr_gain_max:tr_gain_max:tr_gain_max \
	fr_loop_delay:ladder:fr_loop_delay fr_gain_max:ladder:fr_gain_max \
	seq_timeout:seq_timeout:seq_timeout track_loss:track_loss:track_loss \
	angles_8:ladder:angles_8 angles_32:ladder:angles_32 span_odd:ladder:span_odd \
	phase_timeout:phase_timeout:phase_timeout timing_loss:timing_loss:timing_loss center_loss:center_loss:center_loss \
	swap_invert:acq_qpsk:swap_invert span_8:span_dgd:span_8 span_32:span_dgd:span_32 \
	sop_rotation:sop_rotation:track_16qam_dd sop_qpsk_reset:sop_hold:sop_qpsk_reset \
	cd_sign:cd_sign:cd_sign cd_sign_invert:cd_sign:cd_sign_invert cd_sign_restart:cd_sign_restart:traffic
CORNER_TESTS := ladder_c:ladder:ladder_c ladder_d:ladder:ladder_d ladder_e:ladder:ladder_e \
	ladder_f:ladder:ladder_f ladder_a_16qam:ladder:ladder_a_16qam ladder_a_64qam:ladder:ladder_a_64qam \
	ladder_c_16qam:ladder:ladder_c_16qam ladder_c_64qam:ladder:ladder_c_64qam \
	reset_core_acq:reset_core_acq:traffic reset_core_track:reset_core_track:traffic \
	reset_reg_acq:reset_reg_acq:traffic reset_reg_track:reset_reg_track:traffic \
	reset_both_acq:reset_both_acq:traffic reset_both_track:reset_both_track:traffic \
	swap_xy:ladder:swap_xy invert_both:ladder:invert_both \
	invert_y:ladder:invert_y invert_nocd:acq_qpsk:invert_nocd \
	fo_edge:acq_qpsk:fo_edge fo_edge_pos:ladder:fo_edge_pos sop_singular:sop_track:sop_singular \
	pilot_straddle:ladder:pilot_straddle format_change:format_change:format_change restart:restart:traffic \
	mon_fo:mon_fo:mon_fo mon_fo_invert:mon_fo:mon_fo_invert mon_snr:mon_snr:mon_snr mon_ber:mon_ber:mon_ber mon_dgd:mon_dgd:mon_dgd \
	mon_slips:mon_slips:mon_slips mon_cd:mon_cd:mon_cd mon_cd_invert:mon_cd:mon_cd_invert cd_scan:cd_scan:cd_scan cd_scan_invert:cd_scan:cd_scan_invert \
	mon_synth:mon_synth:mon_synth span_16:span_dgd:span_16 \
	stab_dd_rate:ea_stable:stab_dd_rate stab_rde:ea_stable:stab_rde settle_a:ladder:settle_a \
	ladder_k16:ladder:ladder_k16 ladder_k48:ladder:ladder_k48 slip_last_pilot:slip_last_pilot:slip_last_pilot \
	slip_last_pilot_k256:slip_last_pilot:slip_last_pilot_k256 sop_qpsk_reset_seeds:sop_hold_seeds:sop_qpsk_reset \
	cd_sign_sweep:cd_sign:cd_sign_sweep cd_sign_target:cd_sign:cd_sign_target \
	cd_sign_target_invert:cd_sign:cd_sign_target_invert cd_scan_acc:cd_scan_acc:cd_scan_acc \
	cd_sign_levels:cd_sign:cd_sign_levels cd_sign_invert_edge:cd_sign:cd_sign_invert_edge \
	mon_cd_scan:mon_cd_scan:mon_cd_scan
LONG_TESTS := ladder_g:ladder:ladder_g ladder_g_16qam:ladder:ladder_g_16qam ladder_g_64qam:ladder:ladder_g_64qam \
	acq_target:acq_target:acq_target acq_k16:acq_trials:acq_k16 acq_k256:acq_trials:acq_k256 \
	tracking_16qam:tracking:track_16qam
# tracking target: both sweeps and the slip run, each a single long simulation
TRACK_TESTS := tracking_16qam_dd:tracking_sweep:track_16qam_dd tracking_16qam_rde:tracking_sweep:track_16qam_rde \
	slips_16qam:slip_run:track_16qam_slips
LARGE_TESTS := large_qpsk:ladder:large_qpsk large_qpsk_cd:ladder:large_qpsk_cd large_ladder_e:ladder:large_ladder_e \
	large_reset:ladder:large_reset large_tr_gain_max:tr_gain_max:large_tr_gain_max \
	large_tr_stable:ladder:large_tr_stable

LONG_ARGS ?= +trials=20
# superframes counted at each point of the tracking sweeps, after 16 of settling
TRACK_ARGS ?= +frames=64

# fixed-point accuracy: points around the crossing of the model, one run per point and seed, seed by seed
AWGN_FORMATS ?= qpsk 16qam 64qam
AWGN_POINTS_qpsk ?= 7.4 7.6 7.8 8.0
AWGN_POINTS_16qam ?= 14.05 14.25 14.45 14.65
AWGN_POINTS_64qam ?= 20.65 20.85 21.05 21.25
AWGN_SEEDS ?= 1 2 3 4 5 6 7 8
AWGN_SEEDS_qpsk ?= $(AWGN_SEEDS) 9 10 11 12
AWGN_SEEDS_16qam ?= $(AWGN_SEEDS)
# the 64QAM error counts spread more between superframes, so that format takes more seeds
AWGN_SEEDS_64qam ?= $(AWGN_SEEDS) 9 10 11 12 13 14 15 16
AWGN_SKIP ?= 16
AWGN_FRAMES ?= 16
AWGN_JOBS ?= 3
AWGN_DIR := $(BUILD)/awgn
comma := ,
empty :=
space := $(empty) $(empty)
AWGN_RUNS := $(foreach s,$(sort $(foreach f,$(AWGN_FORMATS),$(AWGN_SEEDS_$(f)))),$(foreach f,$(AWGN_FORMATS),\
	$(foreach p,$(if $(filter $(s),$(AWGN_SEEDS_$(f))),$(AWGN_POINTS_$(f))),$(f)@$(p)@$(s))))

.PHONY: run rerun rerun-large corners long large model build build-large compile-large run-list tests clean tracking \
	awgn awgn-rerun awgn-model awgn-points

# the model checks need no design, so they run beside the Verilator build
run:
	@mkdir -p $(BUILD)
	@rm -f $(BUILD)/results.txt
	@$(MAKE) --no-print-directory model >$(BUILD)/model.out 2>&1 & pid=$$!; \
	  $(MAKE) --no-print-directory build; wait $$pid; cat $(BUILD)/model.out
	@cat $(BUILD)/model_results.txt >>$(BUILD)/results.txt 2>/dev/null || \
	  printf "model_check FAIL\nfront_check FAIL\npy_ber FAIL\ntiming_lock FAIL\n" >>$(BUILD)/results.txt
	@$(MAKE) --no-print-directory run-list LIST="$(TESTS)"

# the default tests again on the last build, without the model checks
rerun:
	@rm -f $(BUILD)/results.txt
	@$(MAKE) --no-print-directory run-list LIST="$(TESTS)"

corners:
	@$(MAKE) --no-print-directory build
	@$(MAKE) --no-print-directory run-list LIST="$(CORNER_TESTS)" TEST_TIMEOUT=7200

long:
	@mkdir -p $(BUILD)
	@$(PYTHON) $(ROOT)/dv/py/check_ber.py --long >$(BUILD)/py_ber_long.log 2>&1 && \
	  grep -q "^PASS" $(BUILD)/py_ber_long.log && v=PASS || v=FAIL; \
	  echo "py_ber_long $$v" >>$(BUILD)/results.txt; echo "model py_ber_long: $$v"
	@$(MAKE) --no-print-directory build
	@$(MAKE) --no-print-directory run-list LIST="$(LONG_TESTS)" EXTRA="$(LONG_ARGS)" TEST_TIMEOUT=36000
	@$(MAKE) --no-print-directory awgn-rerun

# the design, the model in fixed point and in double precision, and the NumPy receiver on the same points
awgn:
	@$(MAKE) --no-print-directory build
	@$(MAKE) --no-print-directory awgn-rerun

awgn-rerun:
	@rm -rf $(AWGN_DIR)
	@mkdir -p $(AWGN_DIR)
	@$(MAKE) --no-print-directory awgn-model
	@$(MAKE) --no-print-directory -j$(AWGN_JOBS) awgn-points
	@$(PYTHON) $(ROOT)/dv/py/awgn_sweep.py $(AWGN_DIR) --formats "$(AWGN_FORMATS)" --frames $(AWGN_FRAMES) \
	  $(foreach f,$(AWGN_FORMATS),--points $(f)=$(subst $(space),$(comma),$(strip $(AWGN_POINTS_$(f))))) \
	  $(foreach f,$(AWGN_FORMATS),--seeds $(f)=$(subst $(space),$(comma),$(strip $(AWGN_SEEDS_$(f))))) \
	  --results $(BUILD)/results.txt

# A failed model sweep does not stop the target, because awgn_sweep.py fails the format on its log.
awgn-model:
	@for mode in fixed double; do \
	  args="--quiet --skip $(AWGN_SKIP) --frames $(AWGN_FRAMES)"; [ $$mode = double ] && args="$$args --double"; \
	  for f in $(AWGN_FORMATS); do \
	    case $$f in \
	      qpsk) pts="$(AWGN_POINTS_qpsk)"; seeds="$(AWGN_SEEDS_qpsk)";; \
	      16qam) pts="$(AWGN_POINTS_16qam)"; seeds="$(AWGN_SEEDS_16qam)";; \
	      *) pts="$(AWGN_POINTS_64qam)"; seeds="$(AWGN_SEEDS_64qam)";; \
	    esac; \
	    $(MAKE) --no-print-directory -C $(MODEL) BUILD=$(AWGN_DIR)/model_$$mode run CASES=awgn_$$f \
	      SEEDS="$$seeds" ARGS="$$args --sweep $$(echo $$pts | tr ' ' ',')" || true; \
	  done; \
	done
	@$(PYTHON) $(ROOT)/dv/py/awgn_model.py $(AWGN_DIR)/numpy.txt \
	  $(foreach f,$(AWGN_FORMATS),--esn0 $(f)=$(word 2,$(AWGN_POINTS_$(f)))) >$(AWGN_DIR)/numpy.log 2>&1; \
	  echo "numpy awgn_model: $$(cat $(AWGN_DIR)/numpy.txt 2>/dev/null | wc -l) of 3 formats"

awgn-points: $(addprefix awgn-point-,$(AWGN_RUNS))

awgn-point-%:
	@spec='$*'; f=$${spec%%@*}; rest=$${spec#*@}; p=$${rest%%@*}; seed=$${rest#*@}; \
	  log=$(AWGN_DIR)/rtl_$${f}_$${p}_$${seed}.log; \
	  if [ -x $(BIN) ]; then \
	    timeout $(TEST_TIMEOUT) $(BIN) +test=awgn +case=$(CASES)/awgn_$$f.case +seed=$$seed +pclk_ps=$(PCLK_PS) \
	      +esn0=$$p +frames=$(AWGN_FRAMES) +skip=$(AWGN_SKIP) $(EXTRA) \
	      +verilator+rand+reset+2 +verilator+seed+$$seed >$$log 2>&1; rc=$$?; \
	  else echo "no kb_rx build" >$$log; rc=1; fi; \
	  if [ $$rc -eq 0 ] && grep -q "^PASS awgn" $$log && ! grep -q "^FAIL\|%Error" $$log; \
	  then v=PASS; else v=FAIL; fi; echo "top awgn $$f $$p dB seed $$seed: $$v"

tracking:
	@$(MAKE) --no-print-directory build
	@$(MAKE) --no-print-directory run-list LIST="$(TRACK_TESTS)" TEST_JOBS=3 TEST_TIMEOUT=14400 EXTRA="$(TRACK_ARGS)"

large:
	@mkdir -p $(BUILD)/large
	@rm -f $(BUILD)/large/results.txt
	@$(MAKE) --no-print-directory build-large SYMS=128 BUILD=$(BUILD)/large COVERAGE=0; rc=$$?; \
	  $(MAKE) --no-print-directory run-list SYMS=128 BUILD=$(BUILD)/large LIST="$(LARGE_TESTS)" TEST_TIMEOUT=7200; \
	  exit $$rc

# the large tests again on the last large build
rerun-large:
	@rm -f $(BUILD)/large/results.txt
	@$(MAKE) --no-print-directory run-list SYMS=128 BUILD=$(BUILD)/large LIST="$(LARGE_TESTS)" TEST_TIMEOUT=7200

# names of the default tests, for make coverage
tests:
	@echo $(foreach spec,$(TESTS),$(firstword $(subst :, ,$(spec))))

# a failed build leaves no binary, so every test that needs it fails
build: $(GEN)/kb_params.h
	@mkdir -p $(OBJ)
	@rm -f $(BIN)
	@cd $(ROOT) && $(VERILATOR) --cc --exe --build -j $(JOBS) --assert \
		--x-initial unique --x-assign unique -Wno-fatal -Wno-lint -Wno-style \
		-Irtl/include $(COV_FLAGS) $(RTL_SRC) $(PROBE_SV) $(CHECK_SV) $(COV_SV) --top-module kb_rx -GSYMS_PER_CLK=$(SYMS) \
		-Mdir $(OBJ) -o kb_rx_tb -CFLAGS "$(CXXFLAGS_TB)" -MAKEFLAGS "$(VL_OPT)" $(TB_SRC) \
		>$(BUILD)/build.log 2>&1 \
		|| echo "kb_rx build failed, see $(BUILD)/build.log"

# The large model is verilated without --build, because verilator stays resident during its own build and
# joins the files into a few of about 100 MB. Each generated file is then compiled alone with clang, because
# GCC runs out of 10 GB on the sequential block function of the phase search and transform stages. The model
# is compiled at -O0, where clang at -O1 takes minutes for each of the largest files.
build-large: $(GEN)/kb_params.h
	@mkdir -p $(OBJ)
	@rm -f $(BIN) $(OBJ)/*.gch
	@command -v $(LARGE_CXX) >/dev/null || { echo "kb_rx large build needs $(LARGE_CXX), which is not on PATH"; exit 1; }
	@cd $(ROOT) && $(VERILATOR) --cc --exe --assert \
		--x-initial unique --x-assign unique -Wno-fatal -Wno-lint -Wno-style \
		-Irtl/include $(COV_FLAGS) $(RTL_SRC) $(PROBE_SV) $(CHECK_SV) $(COV_SV) --top-module kb_rx -GSYMS_PER_CLK=$(SYMS) \
		-Mdir $(OBJ) -o kb_rx_tb -CFLAGS "$(CXXFLAGS_TB)" $(TB_SRC) \
		>$(BUILD)/build.log 2>&1 \
		|| { echo "kb_rx large verilation failed, see $(BUILD)/build.log"; exit 1; }
	@$(MAKE) --no-print-directory compile-large

compile-large:
	@command -v $(LARGE_CXX) >/dev/null || { echo "kb_rx large build needs $(LARGE_CXX), which is not on PATH"; exit 1; }
	@$(MAKE) --no-print-directory -C $(OBJ) -f Vkb_rx.mk -j$(LARGE_JOBS) CXX=$(LARGE_CXX) OPT_FAST=-O1 \
		$(notdir $(TB_SRC:.cpp=.o)) >>$(BUILD)/build.log 2>&1 \
		&& $(MAKE) --no-print-directory -C $(OBJ) -f Vkb_rx.mk -j$(LARGE_JOBS) VM_PARALLEL_BUILDS=1 \
		CXX=$(LARGE_CXX) LINK=$(LARGE_CXX) $(LARGE_OPT) >>$(BUILD)/build.log 2>&1 \
		|| { echo "kb_rx large compile failed, see $(BUILD)/build.log"; exit 1; }

# one target per test, so that TEST_JOBS tests can run at once, with @ for the colons of its spec
run-list:
	@mkdir -p $(BUILD)/cov
	@$(MAKE) --no-print-directory -j$(TEST_JOBS) $(addprefix run-test-,$(subst :,@,$(LIST)))

run-test-%:
	@spec='$(subst @,:,$*)'; \
	  name=$${spec%%:*}; rest=$${spec#*:}; fn=$${rest%%:*}; rest=$${rest#*:}; \
	  cs=$${rest%%:*}; pclk=$(PCLK_PS); case $$rest in *:*) pclk=$${rest#*:};; esac; \
	  caseopt=; [ -n "$$cs" ] && caseopt=+case=$(CASES)/$$cs.case; \
	  log=$(BUILD)/$$name.log; cov=$(BUILD)/cov/$$name.dat; rm -f $$cov $$cov.*; \
	  if [ -x $(BIN) ]; then \
	    timeout $(TEST_TIMEOUT) $(BIN) +test=$$fn $$caseopt +seed=$(SEED) +pclk_ps=$$pclk $(EXTRA) \
	      +verilator+rand+reset+2 +verilator+seed+$(SEED) +verilator+coverage+file+$$cov >$$log 2>&1; rc=$$?; \
	  else echo "no kb_rx build" >$$log; rc=1; fi; \
	  if [ $$rc -eq 0 ] && grep -q "^PASS $$fn" $$log && ! grep -q "^FAIL\|%Error" $$log; \
	  then v=PASS; else v=FAIL; fi; \
	  echo "$$name $$v" >>$(BUILD)/results.txt; echo "top $$name: $$v"

$(GEN)/kb_params.h: $(ROOT)/rtl/include/kb_regs.vh $(ROOT)/rtl/include/kb_enums.vh $(ROOT)/rtl/include/kb_widths.vh
	@mkdir -p $(GEN)
	@{ echo "#pragma once"; echo "namespace vh {"; \
	  cat $^ | sed -E -e 's#^\s*//.*##' \
	    -e 's/localparam (integer|\[[0-9:]+\]) /static const long /' \
	    -e "s/[0-9]*'h([0-9A-Fa-f_]+)/0x\1/g" -e "s/[0-9]*'d([0-9]+)/\1/g" \
	    -e ':a' -e 's/(0x[0-9A-Fa-f]*)_/\1/' -e 'ta'; \
	  echo "}"; } >$@

# model checks without the design: C++ model and channel against the NumPy model and theory
$(BUILD)/kb_vectors: $(TB)/vectors.cpp $(TB)/channel.cpp $(MODEL)/kb_model.cpp $(MODEL)/kb_regfile.cpp \
		$(GEN)/kb_params.h
	@$(CXX) -O2 $(CXXFLAGS_TB) -o $@ $(filter %.cpp,$^)

# front-end unit models against the NumPy and SciPy reference
$(BUILD)/front_vectors: $(MODEL)/front_vectors.cpp $(MODEL)/rx_front.cpp $(MODEL)/rx_front.h
	@$(CXX) -O2 -std=c++17 -I$(MODEL) -o $@ $(filter %.cpp,$^)

# lock rule of the timing loop on the closed-loop front-end model
$(BUILD)/timing_lock: $(MODEL)/timing_lock.cpp $(MODEL)/rx_front.cpp $(MODEL)/rx_front.h $(TB)/channel.cpp \
		$(MODEL)/kb_model.cpp
	@$(CXX) -O2 -std=c++17 -I$(MODEL) -I$(TB) -o $@ $(filter %.cpp,$^)

model:
	@mkdir -p $(BUILD)
	@rm -f $(BUILD)/model_results.txt
	@for t in model_check front_check back_check py_ber timing_lock; do \
	  log=$(BUILD)/$$t.log; rc=1; \
	  if [ $$t = model_check ]; then \
	    { $(MAKE) --no-print-directory $(BUILD)/kb_vectors && $(BUILD)/kb_vectors $(BUILD)/vectors $(SYMS) && \
	      $(PYTHON) $(ROOT)/dv/py/check_model.py $(BUILD)/vectors; } >$$log 2>&1; rc=$$?; \
	  elif [ $$t = front_check ]; then \
	    { $(MAKE) --no-print-directory $(BUILD)/front_vectors && $(BUILD)/front_vectors $(BUILD)/front.vec $(SYMS) && \
	      $(PYTHON) $(ROOT)/dv/py/check_front.py $(BUILD)/front.vec $(SYMS); } >$$log 2>&1; rc=$$?; \
	  elif [ $$t = timing_lock ]; then \
	    { $(MAKE) --no-print-directory $(BUILD)/timing_lock && $(BUILD)/timing_lock 8; } >$$log 2>&1; rc=$$?; \
	  elif [ $$t = back_check ]; then \
	    $(PYTHON) $(ROOT)/dv/py/check_back.py --build $(BUILD)/py >$$log 2>&1; rc=$$?; \
	  else \
	    $(PYTHON) $(ROOT)/dv/py/check_ber.py >$$log 2>&1; rc=$$?; \
	  fi; \
	  if [ $$rc -eq 0 ] && grep -q "^PASS" $$log && ! grep -q "^FAIL" $$log; then v=PASS; else v=FAIL; fi; \
	  echo "$$t $$v" >>$(BUILD)/model_results.txt; echo "model $$t: $$v"; \
	done

clean:
	rm -rf $(BUILD)
