# ORFS design configuration for one Mesolite unit on ASAP7

MSL_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
UNIT ?= msl_corr_lane

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# Sources
export VERILOG_FILES := $(shell $(MSL_ROOT)/syn/files.sh $(UNIT))
export VERILOG_INCLUDE_DIRS = $(MSL_ROOT)/rtl/include
export VERILOG_DEFINES = -DMSL_ASAP7 -DSYNTHESIS
export SDC_FILE = $(MSL_ROOT)/syn/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Units kept as black boxes when the glue of msl_top is synthesized
ifneq ($(MSL_BLACKBOXES),)
export SYNTH_BLACKBOXES = $(MSL_BLACKBOXES)
endif

# RAM macros
FAKERAMS = fakeram7_2048x39 fakeram7_64x256 fakeram_256x64 fakeram_256x128 fakeram_32x46
export ADDITIONAL_LEFS = $(foreach m,$(FAKERAMS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(FAKERAMS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Place and route floorplans, one line per unit: core edge in um, placement density, and the
# reduced size of a unit past 40,000 cells. The die adds a 10 um ring around the core for the pins.
# Floorplans of units not yet routed are estimates from their synthesis area.
PNR_CORE_msl_corr_lane = 140
PNR_CORE_msl_data = 130
PNR_CORE_msl_meas = 110
PNR_CORE_msl_rate_switch = 70
PNR_CORE_msl_pwr = 70
PNR_CORE_msl_fe_port = 65
PNR_CORE_msl_sample_ring = 120 190
PNR_CORE_msl_dma_writer = 100
PNR_CORE_msl_host = 140
PNR_CORE_msl_lane_front = 150
PNR_CORE_msl_lane_datapath = 130
PNR_CORE_msl_lane_accum = 70

# Parts of msl_sched. The job register and the issue stage carry whole contexts or
# per-channel vectors at their ports, so their cores are sized for the pins at two tracks
# rather than for the cells. msl_sched_store has no size that fits and is routed as its two
# sub-units. At 32 channels msl_ram_1p cannot address the 64-deep macro with five bits, and at
# 16 the contexts turn into 8,192 flops.
PNR_CORE_msl_sched_power = 40
PNR_CORE_msl_sched_pick = 40
PNR_CORE_msl_sched_job = 150
PNR_CORE_msl_sched_elig = 75
PNR_CORE_msl_sched_chan = 80
PNR_CORE_msl_sched_prop = 75
PNR_CORE_msl_sched_prop_issue = 90

# Parts of msl_loop_engine
PNR_CORE_msl_loop_intake = 70
PNR_CORE_msl_loop_state = 90
PNR_CORE_msl_loop_regs = 45
PNR_CORE_msl_loop_start = 50
PNR_CORE_msl_loop_update = 95
PNR_CORE_msl_loop_window = 60
PNR_CORE_msl_loop_disc = 85
PNR_CORE_msl_loop_lock = 40
PNR_CORE_msl_loop_filter = 80

# Parts of msl_acq
PNR_CORE_msl_acq_max_table = 80 180
PNR_CORE_msl_acq_rotator = 30
PNR_CORE_msl_acq_code_fill = 30
PNR_CORE_msl_acq_snapshot = 130 100
PNR_CORE_msl_acq_stream = 35
PNR_CORE_msl_acq_regs = 40
PNR_CORE_msl_acq_scan = 40
PNR_CORE_msl_acq_handoff = 40
PNR_CORE_msl_acq_drain = 100
PNR_CORE_msl_acq_code_line = 60
PNR_CORE_msl_acq_ctrl = 65
PNR_CORE_msl_acq_corr = 85
PNR_CORE_msl_acq_decim = 85
PNR_CORE_msl_acq_capture = 85

PNR_DENSITY_msl_corr_lane = 0.60

# The pin placer packed 377 lane pins into 41 um of one edge at its default spacing of two
# tracks, and the buffers behind them into the strip inside that edge, so the lane's pins keep
# four tracks apart
PNR_PIN_TRACKS_msl_corr_lane = 4
PNR_PIN_TRACKS_msl_lane_front = 3
PNR_PIN_TRACKS_msl_lane_datapath = 3

# Channel arrays of 64 come out of synthesis above 25,000 cells (msl_sched_elig 33,079), so the
# scheduler's run at 32 and the loop's update stage at 8, where its channel RAM is flops.
PNR_PARAMS_msl_sched_elig = NumChannels 32
PNR_PARAMS_msl_sched_chan = NumChannels 32
PNR_PARAMS_msl_loop_update = NumChannels 8
PNR_PARAMS_msl_acq_corr = CorrCount 32

ifneq ($(MSL_PNR),)
# msl_sched is 53,280 cells even at 8 channels, msl_loop_engine about 80,000 at 8 and msl_acq
# 345,970, so they go by their parts
ifneq ($(filter $(UNIT),msl_acq msl_sched msl_loop_engine),)
$(error config.mk: $(UNIT) is routed by its parts, PNR_PARTS_$(UNIT) in the Makefile)
endif
core_edges := $(PNR_CORE_$(UNIT))
ifeq ($(core_edges),)
$(error config.mk: no place and route floorplan for $(UNIT))
endif
core_width := $(word 1,$(core_edges))
core_height := $(lastword $(core_edges))
export CORE_AREA = 10 10 $(shell echo $$(( $(core_width) + 10 ))) $(shell echo $$(( $(core_height) + 10 )))
export DIE_AREA = 0 0 $(shell echo $$(( $(core_width) + 20 ))) $(shell echo $$(( $(core_height) + 20 )))
export PLACE_DENSITY = $(or $(PNR_DENSITY_$(UNIT)),0.60)
export PLACE_PINS_ARGS = -min_distance $(or $(PNR_PIN_TRACKS_$(UNIT)),2) -min_distance_in_tracks
export PRE_RESIZE_TCL = $(MSL_ROOT)/syn/pnr_resets.tcl
export PRE_CTS_TCL = $(MSL_ROOT)/syn/pnr_resets.tcl
ifneq ($(PNR_PARAMS_$(UNIT)),)
export VERILOG_TOP_PARAMS = $(PNR_PARAMS_$(UNIT))
endif
endif

export MACRO_PLACE_HALO = 2 2
export SKIP_LAST_GASP ?= 1

# Hold is repaired to 20 ps rather than to zero. After a repair to zero the front-end port's
# reset removal checks came out of routing 4.1 ps short at BC, because the port paths are timed
# from one register's clock pin and the routed wires shift the rest of the tree against it.
export HOLD_SLACK_MARGIN = 20
