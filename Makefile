# Mesolite-GNSS build targets (outputs under build/)

SHELL := /bin/bash

# Shipped builds as <file list>:<top module>. Add the full design here next to the wrappers,
# for example rtl/msl_top.f:msl_top
BUILDS := lint/common.f:msl_common_lint_top rtl/msl_top.f:msl_top

VERILATOR_LINT := verilator --lint-only -Wall -Irtl/include lint/verilator.vlt
BUILD := build

.PHONY: all lint elab test test-long formal mutants clean

all: lint elab test

lint:
	@set -e; for build in $(BUILDS); do \
	  list=$${build%%:*}; top=$${build##*:}; \
	  echo "lint $$top: verilator"; \
	  $(VERILATOR_LINT) -f $$list --top-module $$top; \
	  echo "lint $$top: slang"; \
	  slang --quiet --top $$top -f $$list; \
	done

# slang flags variables that are never assigned, because Yosys ties them to x silently
elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for build in $(BUILDS); do \
	  list=$${build%%:*}; top=$${build##*:}; \
	  echo "elab $$top"; \
	  slang --quiet -DSYNTHESIS -Wunassigned-variable -Werror --top $$top -f $$list; \
	  ELAB_TOP=$$top ELAB_LISTS=$$list yosys -q -l $(BUILD)/elab/$$top.log -c scripts/elab.tcl \
	    >/dev/null || { tail -20 $(BUILD)/elab/$$top.log; exit 1; }; \
	done
	@echo "elab msl_loop_engine: mailboxes in one fakeram7_64x256"
	@MACRO_REPORT=$(BUILD)/elab/macros.log yosys -q -l $(BUILD)/elab/macros_run.log -c scripts/macros.tcl \
	  >/dev/null || { tail -20 $(BUILD)/elab/macros_run.log; exit 1; }

test:
	@scripts/run_tests.sh dv/tests.list $(BUILD)/tests

# Frame-sync tests need 7 to 20 s of signal each, one to three hours of simulation
test-long:
	@TEST_TIMEOUT=14400 scripts/run_tests.sh dv/tests_long.list $(BUILD)/tests_long

formal:
	@scripts/run_formal.sh $(BUILD)/formal

# Deeper proof tasks, outside CI
.PHONY: formal-long
formal-long:
	@scripts/run_formal.sh $(BUILD)/formal-long long

# Use case 1 at full length: four channels hold PLL lock for 2 s at 35 dB-Hz, about 25 minutes on one core
.PHONY: uc1
uc1:
	@dv/tests/uc1/run.sh

# Use case 2: 40 seeded acquisition trials over 64 bins at 40 dB-Hz, 1 ms x 20 dwells, outside CI.
# UC2_JOBS trials run side by side, each in its own process.
UC2_JOBS ?= 2
.PHONY: uc2
uc2:
	@TEST_BUILD=$(CURDIR)/$(BUILD)/uc2 dv/unit/acq_trials/run.sh +trials=40 +bins=64 +jobs=$(UC2_JOBS)

# Merges the data that make test leaves, and runs the top-level tests itself when there is none
.PHONY: coverage
coverage:
	@scripts/coverage.sh $(BUILD)/tests

mutants:
	@test -f mutants/table.tsv || { echo "mutants: no mutants/table.tsv"; exit 1; }
	@test -f scripts/mutants.py || { echo "mutants: scripts/mutants.py is not written"; exit 1; }
	python3 scripts/mutants.py mutants/table.tsv $(BUILD)/mutants

clean:
	rm -rf $(BUILD)

# Synthesis and place and route on ASAP7 (ORFS), outputs under build/syn/<unit>
#   make synth                       every unit of msl_top on its own, the glue, and WC timing
#                                    of the linked top
#   make synth UNIT=<top module>     netlist, WC timing report and per-clock summary of one unit
#   make pnr [UNIT=msl_corr_lane]    full flow to route, DRC count and slack at WC and BC

FLOW_HOME ?= /opt/orfs/flow
UNIT ?= msl_top
SYN_CORES ?= 2
SYN_JOBS ?= 3
SYN_DIR = $(CURDIR)/$(BUILD)/syn/$(UNIT)
SYN_ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk MSL_ROOT=$(CURDIR) UNIT=$(UNIT) \
  WORK_HOME=$(SYN_DIR)/orfs FLOW_HOME=$(FLOW_HOME) NUM_CORES=$(SYN_CORES)

# Units of msl_top synthesized on their own, largest first so that the parallel runs end together.
# Every other module of msl_top goes into the glue.
SYN_UNITS := msl_acq msl_loop_engine msl_host msl_sched msl_corr_lane msl_dma_writer msl_data \
  msl_pwr msl_fe_port msl_meas msl_rate_switch msl_sample_ring

syn_dir = $(CURDIR)/$(BUILD)/syn/$(1)
syn_orfs = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk MSL_ROOT=$(CURDIR) UNIT=$(1) \
  WORK_HOME=$(call syn_dir,$(1))/orfs FLOW_HOME=$(FLOW_HOME) NUM_CORES=$(SYN_CORES)
syn_netlist = $(call syn_dir,$(1))/orfs/results/asap7/$(1)/base/1_2_yosys.v

SYN_SINGLE := $(addprefix syn-unit-,$(sort $(SYN_UNITS) $(filter-out msl_top,$(UNIT))))

.PHONY: synth pnr syn-glue $(SYN_SINGLE)

ifeq ($(UNIT),msl_top)
synth:
	@mkdir -p $(SYN_DIR)
	@$(MAKE) --no-print-directory -j$(SYN_JOBS) $(addprefix syn-unit-,$(SYN_UNITS)) syn-glue
	@echo "synth msl_top: linking $(words $(SYN_UNITS)) units under the glue"
	@syn/sta_top.sh $(CURDIR)/$(BUILD)/syn "$(SYN_ORFS)" $(SYN_UNITS)
else
synth: syn-unit-$(UNIT)
endif

# Yosys abc hangs when TMPDIR is a long path, so it is pinned to /tmp
$(SYN_SINGLE): syn-unit-%:
	@mkdir -p $(call syn_dir,$*)
	@echo "synth $*: ORFS log in $(call syn_dir,$*)/orfs_synth.log"
	@TMPDIR=/tmp nice -n 10 $(call syn_orfs,$*) $(call syn_netlist,$*) \
	  > $(call syn_dir,$*)/orfs_synth.log 2>&1 || \
	  { tail -30 $(call syn_dir,$*)/orfs_synth.log; exit 1; }
	@syn/sta.sh $* $(call syn_dir,$*) "$(call syn_orfs,$*)"

# The top alone cannot be linked, so its glue netlist is timed only inside the whole design
syn-glue:
	@mkdir -p $(call syn_dir,msl_top)
	@echo "synth msl_top glue: ORFS log in $(call syn_dir,msl_top)/orfs_synth.log"
	@TMPDIR=/tmp nice -n 10 $(call syn_orfs,msl_top) MSL_BLACKBOXES="$(SYN_UNITS)" \
	  $(call syn_netlist,msl_top) > $(call syn_dir,msl_top)/orfs_synth.log 2>&1 || \
	  { tail -30 $(call syn_dir,msl_top)/orfs_synth.log; exit 1; }

pnr:
	@mkdir -p $(SYN_DIR)
	@echo "pnr $(UNIT): ORFS log in $(SYN_DIR)/orfs_pnr.log"
	@TMPDIR=/tmp $(SYN_ORFS) route > $(SYN_DIR)/orfs_pnr.log 2>&1 || \
	  { tail -30 $(SYN_DIR)/orfs_pnr.log; exit 1; }
	@test -s $(SYN_DIR)/orfs/results/asap7/$(UNIT)/base/5_route.odb
	@$(SYN_ORFS) run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=msl_pnr_report \
	  > $(SYN_DIR)/pnr_report.log 2>&1
	@grep '^PNR' $(SYN_DIR)/pnr_report.log | sed 's/^PNR /$(UNIT) /' | grep . || \
	  { tail -20 $(SYN_DIR)/pnr_report.log; exit 1; }
