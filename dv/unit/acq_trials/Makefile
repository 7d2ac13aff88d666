# Acquisition trial bench (Verilator): the engine alone against the model and the synthesizer's truth
ROOT ?= $(abspath ../../..)
BUILD ?= $(ROOT)/build/acq_trials
RTL := $(shell sed -e '/^+incdir/d' -e 's|^|$(ROOT)/|' $(ROOT)/rtl/acq.f)
MODEL := $(wildcard $(ROOT)/dv/model/*.cpp) $(wildcard $(ROOT)/dv/synth/*.cpp)
HEADERS := $(wildcard $(ROOT)/dv/model/*.h) $(wildcard $(ROOT)/dv/synth/*.h)

.PHONY: build clean

build: $(BUILD)/Vtb_acq_trials_top

$(BUILD)/Vtb_acq_trials_top: $(RTL) tb_acq_trials_top.sv tb_acq_trials.cpp $(MODEL) $(HEADERS)
	verilator --cc --exe --build -j 2 -O3 --assert -MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2" -Wno-fatal -Wno-lint -Wno-style \
	  -I$(ROOT)/rtl/include --top-module tb_acq_trials_top -Mdir $(BUILD) \
	  -CFLAGS "-O2 -std=c++17 -I$(ROOT)/dv/model -I$(ROOT)/dv/synth" \
	  $(RTL) tb_acq_trials_top.sv tb_acq_trials.cpp $(MODEL) -o Vtb_acq_trials_top

clean:
	rm -rf $(BUILD)
