ROOT := $(abspath ../..)
BUILD ?= $(ROOT)/build/model
CXX ?= g++
CASES ?= ladder_a acq_qpsk
SEEDS ?= 1
ARGS ?=
RUN_TIMEOUT ?= 3600

MODEL := $(ROOT)/dv/model
TB := $(ROOT)/dv/tb
BIN := $(BUILD)/loop_model
SRC := $(MODEL)/loop_main.cpp $(MODEL)/rx_loop.cpp $(MODEL)/rx_front.cpp $(MODEL)/rx_back.cpp \
	$(MODEL)/kb_model.cpp $(MODEL)/stage_snr.cpp $(TB)/channel.cpp $(TB)/decoder.cpp
HDR := $(MODEL)/rx_loop.h $(MODEL)/stage_snr.h $(MODEL)/rx_front.h $(MODEL)/rx_back.h $(MODEL)/kb_model.h $(TB)/channel.h $(TB)/decoder.h

.PHONY: all run sop agc clean

all: run

$(BIN): $(SRC) $(HDR)
	@mkdir -p $(BUILD)
	$(CXX) -O2 -std=c++17 -Wall -I$(MODEL) -I$(TB) -o $@ $(SRC)

# one log per case, and a failing case fails the target
run: $(BIN)
	@rc=0; for c in $(CASES); do \
	  log=$(BUILD)/$$c.log; \
	  timeout $(RUN_TIMEOUT) $(BIN) --cases $(ROOT)/dv/tests/cases --seeds "$(SEEDS)" $(ARGS) $$c >$$log 2>&1 \
	    && v=PASS || { v=FAIL; rc=1; }; \
	  tail -1 $$log; echo "loop $$c: $$v"; \
	done; exit $$rc

SOP_BIN := $(BUILD)/sop_check

$(SOP_BIN): $(MODEL)/sop_check.cpp $(MODEL)/kb_model.cpp $(TB)/channel.cpp $(TB)/channel.h
	@mkdir -p $(BUILD)
	$(CXX) -O2 -std=c++17 -Wall -I$(MODEL) -I$(TB) -o $@ $(MODEL)/sop_check.cpp $(MODEL)/kb_model.cpp $(TB)/channel.cpp

# rotation rate, axis and linewidth of the channel emulator, with and without phase noise
sop: $(SOP_BIN)
	$(SOP_BIN) 1e6 500e3 1
	$(SOP_BIN) 1e6 0 2

AGC_BIN := $(BUILD)/agc_gear

$(AGC_BIN): $(MODEL)/agc_gear.cpp $(MODEL)/rx_front.cpp $(MODEL)/rx_front.h
	@mkdir -p $(BUILD)
	$(CXX) -O2 -std=c++17 -Wall -I$(MODEL) -I$(TB) -o $@ $(MODEL)/agc_gear.cpp $(MODEL)/rx_front.cpp

# conditioner power after the agc gear at both builds, with the gear and without it
agc: $(AGC_BIN)
	$(AGC_BIN) 256 8
	$(AGC_BIN) 0 8

clean:
	rm -rf $(BUILD)
