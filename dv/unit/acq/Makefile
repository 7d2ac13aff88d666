# Acquisition unit testbench (Verilator)
ROOT  := ../../..
BUILD ?= $(ROOT)/build/acq
SRCS  := $(shell sed -e '/^+incdir/d' -e 's|^|$(ROOT)/|' $(ROOT)/rtl/acq.f) tb_acq_top.sv

.PHONY: run clean

run: $(BUILD)/Vtb_acq_top
	$(BUILD)/Vtb_acq_top

$(BUILD)/Vtb_acq_top: $(SRCS) tb_acq.cpp acq_ref.h
	verilator --cc --exe --build -j 2 -O2 --assert -Wno-fatal -Wno-lint -Wno-style \
	  -I$(ROOT)/rtl/include --top-module tb_acq_top -Mdir $(BUILD) \
	  -CFLAGS "-O2 -std=c++17" $(SRCS) tb_acq.cpp -o Vtb_acq_top

clean:
	rm -rf $(BUILD)
