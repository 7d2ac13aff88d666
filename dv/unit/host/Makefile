# Unit tests of msl_host and msl_dma_writer
ROOT ?= $(abspath ../../..)
BUILD ?= $(ROOT)/build/host
SEED ?= 1
VFLAGS = --cc --exe --build --assert -Wno-fatal -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM \
	-O2 -CFLAGS "-O1 -std=c++17 -I$(ROOT)/include -I$(CURDIR)" \
	-I$(ROOT)/rtl/include $(ROOT)/lint/verilator.vlt
DMA_SOURCES = $(ROOT)/rtl/msl_pkg.sv $(ROOT)/rtl/common/msl_ram_1p.sv \
	$(ROOT)/rtl/host/msl_host_pkg.sv $(ROOT)/rtl/host/msl_dma_writer.sv
HOST_SOURCES = $(ROOT)/rtl/msl_pkg.sv $(ROOT)/rtl/host/msl_host_pkg.sv \
	$(ROOT)/rtl/common/msl_clock_gate.sv $(ROOT)/rtl/common/msl_ram_1p.sv \
	$(wildcard $(ROOT)/rtl/host/msl_host_regs.sv) $(ROOT)/rtl/host/msl_host_chan.sv \
	$(ROOT)/rtl/host/msl_host_decode.sv $(ROOT)/rtl/host/msl_host_front.sv \
	$(ROOT)/rtl/host/msl_host.sv

# The macro builds map the record RAM to fakeram7_64x256 with the gate-level macro model, whose
# output changes on every cycle that is not a read
MACRO_FLAGS = -DMSL_ASAP7 --x-assign unique --x-initial unique $(ROOT)/dv/gate/asap7_extra.v

.PHONY: test macro dma flood host dma_macro flood_macro clean

test: dma flood host

macro: dma_macro flood_macro

dma: $(BUILD)/dma/Vmsl_dma_writer
	$< +seed=$(SEED)

flood: $(BUILD)/flood/Vmsl_dma_writer
	$< +seed=$(SEED)

host: $(BUILD)/host/Vmsl_host
	$< +seed=$(SEED)

dma_macro: $(BUILD)/dma_macro/Vmsl_dma_writer
	$< +seed=$(SEED) +verilator+rand+reset+2

flood_macro: $(BUILD)/flood_macro/Vmsl_dma_writer
	$< +seed=$(SEED) +verilator+rand+reset+2

$(BUILD)/dma/Vmsl_dma_writer: tb_dma_writer.cpp tb_bits.h $(DMA_SOURCES)
	verilator $(VFLAGS) --top-module msl_dma_writer -Mdir $(BUILD)/dma $(DMA_SOURCES) $(CURDIR)/tb_dma_writer.cpp

$(BUILD)/flood/Vmsl_dma_writer: tb_dma_flood.cpp tb_bits.h $(DMA_SOURCES)
	verilator $(VFLAGS) --top-module msl_dma_writer -Mdir $(BUILD)/flood $(DMA_SOURCES) $(CURDIR)/tb_dma_flood.cpp

$(BUILD)/dma_macro/Vmsl_dma_writer: tb_dma_writer.cpp tb_bits.h $(DMA_SOURCES) $(ROOT)/dv/gate/asap7_extra.v
	verilator $(VFLAGS) $(MACRO_FLAGS) --top-module msl_dma_writer -Mdir $(BUILD)/dma_macro $(DMA_SOURCES) \
	  $(CURDIR)/tb_dma_writer.cpp

$(BUILD)/flood_macro/Vmsl_dma_writer: tb_dma_flood.cpp tb_bits.h $(DMA_SOURCES) $(ROOT)/dv/gate/asap7_extra.v
	verilator $(VFLAGS) $(MACRO_FLAGS) --top-module msl_dma_writer -Mdir $(BUILD)/flood_macro $(DMA_SOURCES) \
	  $(CURDIR)/tb_dma_flood.cpp

# The host bench makes units fall silent, so the rule that a unit answers within RegUnitTimeout
# cycles is not asserted there
$(BUILD)/host/Vmsl_host: tb_host.cpp tb_bits.h $(HOST_SOURCES) $(ROOT)/include/msl_regs.h
	verilator $(VFLAGS) -DMSL_UNIT_FAULTS --top-module msl_host -Mdir $(BUILD)/host $(HOST_SOURCES) \
	  $(CURDIR)/tb_host.cpp

clean:
	rm -rf $(BUILD)/dma $(BUILD)/flood $(BUILD)/host $(BUILD)/dma_macro $(BUILD)/flood_macro
