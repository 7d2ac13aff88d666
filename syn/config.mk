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

# Floorplan for the lane, the only unit taken through place and route so far
ifeq ($(UNIT),msl_corr_lane)
export DIE_AREA = 0 0 160 160
export CORE_AREA = 10 10 150 150
export PLACE_DENSITY = 0.60
endif

export MACRO_PLACE_HALO = 2 2
export SKIP_LAST_GASP ?= 1
