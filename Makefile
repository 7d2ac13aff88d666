# Mesolite-GNSS build targets (outputs under build/)

SHELL := /bin/bash

# Shipped builds as <file list>:<top module>. Add the full design here next to the wrappers,
# for example rtl/msl_top.f:msl_top
BUILDS := lint/common.f:msl_common_lint_top

VERILATOR_LINT := verilator --lint-only -Wall -Irtl/include lint/verilator.vlt
BUILD := build

.PHONY: all lint elab test formal mutants clean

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

test:
	@scripts/run_tests.sh dv/tests.list $(BUILD)/tests

formal:
	@scripts/run_formal.sh $(BUILD)/formal

mutants:
	@test -f mutants/table.tsv || { echo "mutants: no mutants/table.tsv"; exit 1; }
	@test -f scripts/mutants.py || { echo "mutants: scripts/mutants.py is not written"; exit 1; }
	python3 scripts/mutants.py mutants/table.tsv $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
