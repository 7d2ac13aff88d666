# Lane unit testbench (Verilator)
ROOT  := ../../..
BUILD ?= $(ROOT)/build/lane
SRCS  := $(shell sed -e '/^+incdir/d' -e 's|^|$(ROOT)/|' $(ROOT)/rtl/lane.f) tb_lane_top.sv

.PHONY: run clean

run: $(BUILD)/Vtb_lane_top
	$(BUILD)/Vtb_lane_top

$(BUILD)/Vtb_lane_top: $(SRCS) tb_lane.cpp
	verilator --cc --exe --build -O2 --assert -Wno-fatal -Wno-lint -Wno-style \
	  -I$(ROOT)/rtl/include --top-module tb_lane_top -Mdir $(BUILD) \
	  -CFLAGS "-O2 -std=c++17" $(SRCS) tb_lane.cpp -o Vtb_lane_top

clean:
	rm -rf $(BUILD)
