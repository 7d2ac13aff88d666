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
	@echo "elab msl_top: ASAP7 macro build"
	@slang --quiet -DMSL_ASAP7 -DSYNTHESIS -Wunassigned-variable -Werror --top msl_top -f rtl/msl_top.f \
	  dv/gate/asap7_extra.v
	@echo "elab msl_loop_engine: mailboxes in one fakeram7_64x256"
	@MACRO_REPORT=$(BUILD)/elab/macros.log yosys -q -l $(BUILD)/elab/macros_run.log -c scripts/macros.tcl \
	  >/dev/null || { tail -20 $(BUILD)/elab/macros_run.log; exit 1; }

test:
	@scripts/run_tests.sh dv/tests.list $(BUILD)/tests

# Frame-sync tests need 7 to 20 s of signal each, 20 to 40 minutes of simulation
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

# Use case 2: seeded acquisition trials over 64 bins at 40 dB-Hz and 1 ms coherent, outside CI.
# The default of 20 dwells reaches the detection rate, and UC2_DWELLS=1 is the search that fits the
# cycle budget. UC2_JOBS trials run side by side, each in its own process.
UC2_DWELLS ?= 20
UC2_TRIALS ?= 40
UC2_JOBS ?= 2
.PHONY: uc2
uc2:
	@TEST_BUILD=$(CURDIR)/$(BUILD)/uc2 dv/unit/acq_trials/run.sh +trials=$(UC2_TRIALS) +bins=64 \
	  +dwells=$(UC2_DWELLS) +jobs=$(UC2_JOBS)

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

# Synthesis and place and route on ASAP7 (ORFS), outputs under build/syn/<unit> and
# build/pnr/<unit>
#   make synth                       every unit of msl_top on its own, the glue, and WC timing
#                                    of the linked top
#   make synth UNIT=<top module>     netlist, WC timing report and per-clock summary of one unit
#   make pnr [UNIT=<unit>]           every unit of msl_top in turn, or one, to route, with cells,
#                                    area, DRC count, unrouted nets and slack at WC and BC
#   make pnr PNR_UNITS="<units>"     a list of units in turn

FLOW_HOME ?= /opt/orfs/flow
UNIT ?= msl_top
SYN_CORES ?= 2
SYN_JOBS ?= 3
SYN_DIR = $(CURDIR)/$(BUILD)/syn/$(UNIT)
SYN_ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk MSL_ROOT=$(CURDIR) UNIT=$(UNIT) \
  WORK_HOME=$(SYN_DIR)/orfs FLOW_HOME=$(FLOW_HOME) NUM_CORES=$(SYN_CORES)

# Units of msl_top synthesized on their own, largest first so that the parallel runs end together.
# Every other module of msl_top goes into the glue. msl_clock_ctrl stays there too, because its
# reset synchronizer drives the core_rst_n net that syn/constraint_top.sdc cuts in the glue
# netlist, and its clock gates are the roots of the gated clock trees that only the linked top
# can time.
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

# Place and route runs one unit at a time in build/pnr/<unit>, apart from the synthesis netlists,
# because a unit may run at a reduced size. The lane's detailed routing needs more memory than
# the machine has, so the lane is routed as its three sub-units. msl_sched, msl_loop_engine and
# msl_acq have no reduced size under 40,000 cells and go by their sub-units, smallest first, some
# at the reduced sizes in config.mk. The parts leave out the logic in the unit top itself.
# msl_sched_store is routed as its two sub-units, and the delay rings of the loop datapath are
# left out.
PNR_PARTS_msl_corr_lane = msl_lane_front msl_lane_datapath msl_lane_accum
PNR_PARTS_msl_sched = msl_sched_power msl_sched_pick msl_sched_prop_issue msl_sched_job \
  msl_sched_prop msl_sched_elig msl_sched_chan
PNR_PARTS_msl_loop_engine = msl_loop_state msl_loop_intake msl_loop_lock msl_loop_start \
  msl_loop_regs msl_loop_window msl_loop_filter msl_loop_disc msl_loop_update
PNR_PARTS_msl_acq = msl_acq_max_table msl_acq_rotator msl_acq_code_fill msl_acq_snapshot \
  msl_acq_stream msl_acq_regs msl_acq_scan msl_acq_handoff msl_acq_drain msl_acq_code_line \
  msl_acq_ctrl msl_acq_corr msl_acq_decim msl_acq_capture
pnr_parts = $(or $(PNR_PARTS_$(1)),$(1))
PNR_UNITS ?= $(foreach unit,$(if $(filter msl_top,$(UNIT)),$(SYN_UNITS),$(UNIT)),$(call pnr_parts,$(unit)))
PNR_CORES ?= 4
pnr_dir = $(CURDIR)/$(BUILD)/pnr/$(1)
pnr_orfs = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk MSL_ROOT=$(CURDIR) UNIT=$(1) MSL_PNR=1 \
  WORK_HOME=$(call pnr_dir,$(1))/orfs FLOW_HOME=$(FLOW_HOME) NUM_CORES=$(PNR_CORES)

PNR_SINGLE := $(addprefix pnr-unit-,$(sort $(SYN_UNITS) $(PNR_UNITS)))

.PHONY: $(PNR_SINGLE)

# The whole-top run ends with the use-case-4 power run on the synthesis netlists
pnr:
	@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit-$$unit || status=1; \
	done; \
	$(if $(filter msl_top,$(UNIT)),$(MAKE) --no-print-directory power || status=1;) \
	exit $$status

$(PNR_SINGLE): pnr-unit-%:
	@mkdir -p $(call pnr_dir,$*)
	@echo "pnr $*: ORFS log in $(call pnr_dir,$*)/orfs_pnr.log"
	@TMPDIR=/tmp $(call pnr_orfs,$*) route > $(call pnr_dir,$*)/orfs_pnr.log 2>&1 || \
	  { tail -30 $(call pnr_dir,$*)/orfs_pnr.log; exit 1; }
	@$(call pnr_orfs,$*) run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl \
	  RUN_LOG_NAME_STEM=msl_pnr_report > $(call pnr_dir,$*)/pnr_report.log 2>&1; \
	  status=$$?; grep -E '^PNR(_BOUND|_ERROR|_FAIL)? ' $(call pnr_dir,$*)/pnr_report.log | \
	  sed -e 's/^PNR /$* /' -e 's/^PNR_BOUND /$* bound /' | tee $(call pnr_dir,$*)/summary.txt; \
	  grep -q '^PNR WC ' $(call pnr_dir,$*)/pnr_report.log || tail -20 $(call pnr_dir,$*)/pnr_report.log; \
	  exit $$status

# Gate-level checks on the netlists of make synth, outside CI. GATE_SYN is the synthesis folder
# they read, build/syn by default.
#   make gate-test [GATE_TEST=track_4ch] [GATE_UNITS="msl_top <units>"]
#                      one top-level test in Verilator with the named units as netlists
#                      (msl_top is the glue), by default the whole top
#   make gate-reset [GATE_RESET_TOP=msl_top]
#                      reset from unknown state in Icarus, every control output known after it
#   make power [POWER_UNITS=all]
#                      use-case-4 dynamic power in OpenSTA from SAIF windows of the gate-level
#                      uc4_power run, sharing the testbench build of make gate-test
GATE_DIR = $(CURDIR)/$(BUILD)/gate
GATE_CELLS = $(GATE_DIR)/asap7_cells.v
GATE_SYN ?= $(CURDIR)/$(BUILD)/syn
GATE_TEST ?= track_4ch
GATE_UNITS ?= msl_top $(SYN_UNITS)
GATE_RESET_TOP ?= msl_top
GATE_JOBS ?= 2
export GATE_SYN

# The whole top could not be built in one Verilator run, so the power run simulates the units in groups.
# By default it takes only the groups whose gate-level build has finished on the 23 GB machine, and
# leaves msl_data, msl_meas, msl_sched, msl_loop_engine and msl_acq as RTL with no figure, so that a
# whole-top make pnr does not stall in Verilator. The run then fails, because its figure does not
# cover the whole design. POWER_UNITS=all runs every unit of GATE_UNITS.
POWER_UNITS ?= msl_top msl_pwr msl_fe_port msl_rate_switch msl_sample_ring msl_dma_writer msl_corr_lane msl_host
POWER_GROUPS_ALL = msl_top msl_pwr msl_fe_port msl_rate_switch msl_sample_ring msl_dma_writer,msl_corr_lane,\
  msl_data msl_meas,msl_host,msl_sched,msl_loop_engine,msl_acq
POWER_GROUPS_BUILT = msl_top msl_pwr msl_fe_port msl_rate_switch msl_sample_ring msl_dma_writer,msl_corr_lane,msl_host
POWER_GROUPS ?= $(if $(filter all,$(POWER_UNITS)),$(POWER_GROUPS_ALL),$(POWER_GROUPS_BUILT))
POWER_JOBS ?= 2
export POWER_GROUPS POWER_JOBS

.PHONY: gate-cells gate-test gate-reset power

# Cell models from the Liberty functions of the synthesis libraries, the macros are in
# dv/gate/asap7_extra.v
gate-cells:
	@mkdir -p $(GATE_DIR)
	@libs=$$($(call syn_orfs,msl_top) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p' | \
	  tr ' ' '\n' | grep -v /fakeram | xargs); \
	  [[ -n "$$libs" ]] || { echo "gate-cells: could not read WC_LIB_FILES"; exit 1; }; \
	  python3 dv/gate/cells.py $$libs > $(GATE_CELLS).new 2> $(GATE_DIR)/cells.log || \
	    { cat $(GATE_DIR)/cells.log; exit 1; }; \
	  if cmp -s $(GATE_CELLS).new $(GATE_CELLS); then rm $(GATE_CELLS).new; else mv $(GATE_CELLS).new $(GATE_CELLS); fi

gate-test: gate-cells
	@MSL_TB_JOBS=$(GATE_JOBS) syn/gate_tb.sh $(GATE_DIR)/tb $(GATE_TEST) $(GATE_CELLS) $(GATE_UNITS)

power: gate-cells
	@MSL_TB_JOBS=$(GATE_JOBS) syn/power.sh $(GATE_DIR) "$(call syn_orfs,msl_top)" $(GATE_CELLS) \
	  $(if $(filter all,$(POWER_UNITS)),$(GATE_UNITS),$(POWER_UNITS))

gate-reset: gate-cells
	@syn/gate_reset.sh $(GATE_DIR)/reset_$(GATE_RESET_TOP) $(GATE_RESET_TOP) $(GATE_CELLS) \
	  $(SYN_UNITS)
